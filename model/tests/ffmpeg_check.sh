#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
reference=${AJG_REF:-$root/model/ajg_ref}

if ! command -v ffmpeg >/dev/null 2>&1; then
    echo "ffmpeg_check: FAIL, ffmpeg is not installed"
    exit 1
fi
if [[ ! -x $reference ]]; then
    echo "ffmpeg_check: FAIL, $reference is not built"
    exit 1
fi

work_parent=${TMPDIR:-$root/build/model}
mkdir -p "$work_parent"
work=$(mktemp -d "$work_parent/ffmpeg_check.XXXXXX")
trap 'rm -rf "$work"' EXIT

# model format, ffmpeg pix_fmt, crop size, crop origin
cases=(
    "argb8888    bgra      38x22 3,5"
    "rgb565      rgb565le  20x34 1,2"
    "argb2101010 x2rgb10le 30x18 5,1"
    "nv12        nv12      36x20 2,4"
    "p010        p010le    28x40 6,2"
)

runs=0
failed=0
for entry in "${cases[@]}"; do
    read -r fmt pix_fmt size origin <<<"$entry"
    for rot in 0 90 180 270; do
        for mirror in 0 1; do
            filters=()
            (( mirror )) && filters+=(hflip)
            case $rot in
                90) filters+=("transpose=clock") ;;
                180) filters+=(hflip vflip) ;;
                270) filters+=("transpose=cclock") ;;
            esac
            chain=$(IFS=,; echo "${filters[*]:-null}")
            flags=(--fmt "$fmt" --layout linear --rot "$rot" --src "$size" --crop-origin "$origin"
                   --seed $((rot + mirror + 17)))
            (( mirror )) && flags+=(--mirror)
            name="$fmt rot $rot mirror $mirror"

            "$reference" "${flags[@]}" --dump-source "$work/source.raw" --dump-rotated "$work/model.raw"
            ffmpeg -nostdin -v error -f rawvideo -pix_fmt "$pix_fmt" -s "$size" -i "$work/source.raw" \
                -vf "$chain" -f rawvideo -pix_fmt "$pix_fmt" -y "$work/ffmpeg.raw"

            runs=$((runs + 1))
            if cmp -s "$work/model.raw" "$work/ffmpeg.raw"; then
                echo "ffmpeg_check: $name ($chain) matches"
            else
                echo "ffmpeg_check: $name ($chain) DIFFERS"
                failed=$((failed + 1))
            fi
        done
    done
done

if (( failed )); then
    echo "ffmpeg_check: FAIL, $failed of $runs orientations differ"
    exit 1
fi
echo "ffmpeg_check: PASS, $runs orientations match byte for byte"
