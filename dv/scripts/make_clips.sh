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

# name, lavfi source, size, frames, first frame
clips=(
  "testsrc2    testsrc2=size=64x48:rate=25                                      64x48  3 0"
  "testsrc2    testsrc2=size=96x32:rate=25                                      96x32  2 0"
  "mandelbrot  mandelbrot=size=96x32:rate=25                                    96x32  3 0"
  "mandelbrot  mandelbrot=size=80x64:rate=25                                    80x64  2 0"
  "noise       nullsrc=size=80x64:rate=25,geq=lum='random(1)*255':cb=128:cr=128 80x64  2 0"
  "noise       nullsrc=size=64x48:rate=25,geq=lum='random(1)*255':cb=128:cr=128 64x48  3 0"
)

# The widest picture, two MB rows
clips+=(
  "testsrc2    testsrc2=size=4096x32:rate=25                                    4096x32 2 0"
  "mandelbrot  mandelbrot=size=4096x32:rate=25                                  4096x32 2 0"
)

# Held-out clips of dv/tests/ratio_holdout.list, never used to choose thresholds
clips+=(
  "testsrc2    testsrc2=size=64x48:rate=25                                      64x48  3 40"
  "testsrc2    testsrc2=size=112x32:rate=25                                     112x32 2 0"
  "mandelbrot  mandelbrot=size=96x32:rate=25                                    96x32  3 120"
  "mandelbrot  mandelbrot=size=64x64:rate=25                                    64x64  2 0"
  "noise       nullsrc=size=96x48:rate=25,geq=lum='random(1)*255':cb=128:cr=128 96x48  2 0"
  "noise       nullsrc=size=48x48:rate=25,geq=lum='random(1)*255':cb=128:cr=128 48x48  3 0"
)

for line in "${clips[@]}"; do
  read -r name source size frames first <<<"$line"
  file=$out/${name}_${size}.yuv
  if [ "$first" -gt 0 ]; then
    file=$out/${name}_${size}_f${first}.yuv
    source="$source,trim=start_frame=$first,setpts=PTS-STARTPTS"
  fi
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
