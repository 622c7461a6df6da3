#!/usr/bin/env bash
# =============================================================================
# make_clips.sh : generate the raw 4:2:0 test clips
# =============================================================================
# usage: make_clips.sh OUTDIR
set -euo pipefail

out=${1:?usage: make_clips.sh OUTDIR}

if ! command -v ffmpeg >/dev/null 2>&1; then
  echo "make_clips.sh: ffmpeg not found, the clip tests cannot run" >&2
  exit 1
fi

mkdir -p "$out"

# name, lavfi source, size, frames
clips=(
  "testsrc2    testsrc2=size=64x48:rate=25                                      64x48 3"
  "testsrc2    testsrc2=size=96x32:rate=25                                      96x32 2"
  "mandelbrot  mandelbrot=size=96x32:rate=25                                    96x32 3"
  "mandelbrot  mandelbrot=size=80x64:rate=25                                    80x64 2"
  "noise       nullsrc=size=80x64:rate=25,geq=lum='random(1)*255':cb=128:cr=128 80x64 2"
  "noise       nullsrc=size=64x48:rate=25,geq=lum='random(1)*255':cb=128:cr=128 64x48 3"
)

for line in "${clips[@]}"; do
  read -r name source size frames <<<"$line"
  file=$out/${name}_${size}.yuv
  ffmpeg -nostdin -hide_banner -loglevel error -y -f lavfi -i "$source" \
    -frames:v "$frames" -pix_fmt yuv420p -f rawvideo "$file"
  w=${size%x*}
  h=${size#*x}
  want=$((w * h * 3 / 2 * frames))
  have=$(stat -c %s "$file")
  if [ "$have" -ne "$want" ]; then
    echo "make_clips.sh: $file has $have bytes, expected $want" >&2
    exit 1
  fi
  echo "$file"
done
