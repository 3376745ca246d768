#!/usr/bin/env bash
set -euo pipefail

out=${1:?usage: gen_content.sh OUTDIR WIDTH HEIGHT}
size=${2:?width}x${3:?height}
command -v ffmpeg >/dev/null || { echo "gen_content: ffmpeg not found" >&2; exit 1; }
mkdir -p "$out"

for depth in 8 10; do
  if [ "$depth" = 8 ]; then format=yuv420p; else format=yuv420p10le; fi
  ffmpeg -hide_banner -loglevel error -y -f lavfi -i "testsrc2=size=$size:rate=1" \
    -frames:v 1 -pix_fmt "$format" -f rawvideo "$out/testsrc2_$depth.yuv"
  ffmpeg -hide_banner -loglevel error -y -f lavfi -i "testsrc2=size=$size:rate=1" \
    -vf "noise=alls=20:allf=t" -frames:v 1 -pix_fmt "$format" -f rawvideo \
    "$out/testsrc2_noisy_$depth.yuv"
  ffmpeg -hide_banner -loglevel error -y -f lavfi -i "mandelbrot=size=$size:rate=1" \
    -vf "noise=alls=20:allf=t" -frames:v 1 -pix_fmt "$format" -f rawvideo \
    "$out/mandelbrot_$depth.yuv"
done
