#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
checker=${LUT3D_CHECK:-$root/build/model/lut3d_check}

if ! command -v ffmpeg >/dev/null 2>&1; then
    echo "lut3d_ffmpeg: FAIL, ffmpeg is not installed"
    exit 1
fi
if [[ ! -x $checker ]]; then
    echo "lut3d_ffmpeg: FAIL, $checker is not built"
    exit 1
fi

cubes=("$root"/dv/tests/cases/lut3d_*.cube)
if [[ ! -e ${cubes[0]} ]]; then
    echo "lut3d_ffmpeg: FAIL, no .cube tables in dv/tests/cases"
    exit 1
fi

work_parent=${TMPDIR:-$root/build/model}
mkdir -p "$work_parent"
work=$(mktemp -d "$work_parent/lut3d_ffmpeg.XXXXXX")
trap 'rm -rf "$work"' EXIT

size=$("$checker" --ffmpeg-input "$work/input.raw")

runs=0
failed=0
for cube in "${cubes[@]}"; do
    runs=$((runs + 1))
    if ! ffmpeg -nostdin -v error -f rawvideo -pix_fmt rgb48le -s "$size" -i "$work/input.raw" \
        -vf "lut3d=file='$cube':interp=tetrahedral" -f rawvideo -pix_fmt rgb48le -y "$work/ffmpeg.raw"; then
        echo "lut3d_ffmpeg: $(basename "$cube") FAIL, ffmpeg did not run"
        failed=$((failed + 1))
        continue
    fi
    "$checker" --ffmpeg-compare "$cube" "$work/ffmpeg.raw" || failed=$((failed + 1))
done

if (( failed )); then
    echo "lut3d_ffmpeg: FAIL, $failed of $runs tables differ from ffmpeg by more than 1 LSB"
    exit 1
fi
echo "lut3d_ffmpeg: PASS, $runs tables within 1 LSB of ffmpeg's tetrahedral lut3d"
