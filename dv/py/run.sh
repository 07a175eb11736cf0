#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
python3 -c "import numpy, onnx, onnxruntime" || { echo "0 passed, 1 failed (numpy, onnx or onnxruntime missing)"; exit 1; }
# top_* cases are inputs of the top-level testbench, built by its own generator
cases=""
for f in "$root"/dv/tests/cases/*.json; do
  case $(basename "$f") in
    top_*) ;;
    *) cases="$cases $f" ;;
  esac
done
[ -n "$cases" ] || { echo "0 passed, 1 failed (no cases)"; exit 1; }
python3 "$root/dv/py/hbd_case.py" "$root/build/model/cases" $cases
