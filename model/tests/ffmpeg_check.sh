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

# overlay format, ffmpeg pix_fmt, layout, rectangle in the window, overlay origin
overlays=(
    "argb8888    bgra      linear 3,2,14,9  5,3"
    "rgb565      rgb565le  tile32 0,0,22,22 33,1"
    "argb2101010 x2rgb10le linear 7,11,15,11 2,7"
    "argb8888    bgra      tile32 21,21,1,1 30,2"
)

for entry in "${overlays[@]}"; do
    read -r fmt pix_fmt layout rect origin <<<"$entry"
    IFS=, read -r _ _ width height <<<"$rect"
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
            size=${width}x${height}
            (( rot % 180 )) && size=${height}x${width}
            flags=(--fmt argb8888 --rot "$rot" --src 38x22 --crop-origin 1,1 --seed $((rot + mirror + 5))
                   --ovl-rect "$rect" --ovl-fmt "$fmt" --ovl-layout "$layout" --ovl-src "$origin" --ovl-alpha 77)
            (( mirror )) && flags+=(--mirror)
            name="overlay $fmt $layout rect $rect rot $rot mirror $mirror"

            "$reference" "${flags[@]}" --dump-overlay-source "$work/source.raw" --dump-overlay "$work/model.raw"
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
