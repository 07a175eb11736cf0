#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
python3 -c "import numpy, onnx, onnxruntime" || { echo "0 passed, 1 failed (numpy, onnx or onnxruntime missing)"; exit 1; }
python3 "$root/dv/py/hbd_case.py" "$root/build/model/cases" "$root"/dv/tests/cases/*.json
