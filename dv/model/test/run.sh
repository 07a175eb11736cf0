#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
out="$root/build/model"
mkdir -p "$out"
gcc -std=c11 -O2 -Wall -Wextra -Werror -o "$out/hbd_ref_selftest" \
  "$root"/dv/model/test/hbd_ref_selftest.c "$root"/dv/model/hbd_ref_*.c -lquadmath -lm
"$out/hbd_ref_selftest"
