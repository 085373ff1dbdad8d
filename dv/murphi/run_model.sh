#!/bin/sh
# Usage: run_model.sh NAME   (checks dv/murphi/NAME.m)
# BUILD_DIR overrides build/model, MODEL_THREADS the verifier's thread count.
set -eu

if [ $# -ne 1 ]; then
    echo "usage: $0 NAME" >&2
    exit 2
fi

name=$1
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
model=$here/$name.m
build=${BUILD_DIR:-$root/build/model}
cc=${CC:-cc}

if [ ! -f "$model" ]; then
    echo "run_model: no model $model" >&2
    exit 1
fi
if ! command -v rumur >/dev/null 2>&1; then
    echo "run_model: rumur not found (Debian package rumur)" >&2
    exit 1
fi

# Stuck rather than stuttering deadlock detection, so that a model may keep a
# rule that is enabled but changes nothing once every transaction is done.
mkdir -p "$build"
rumur --quiet --deadlock-detection stuck --threads "${MODEL_THREADS:-0}" --output "$build/$name.c" "$model"
$cc -std=gnu11 -O2 -mcx16 -pthread -o "$build/$name" "$build/$name.c"

# The verifier exits non-zero on an error, but its summary is checked as well
# so that a crash or an interrupted run never reads as a pass.
log=$build/$name.log
start=$(date +%s)
status=0
"$build/$name" >"$log" 2>&1 || status=$?
end=$(date +%s)

grep -E 'error|deadlock|failed|Status|No error found|states,' "$log" | grep -v '^$' | tail -n 12
states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -n 1)
echo "run_model: $name: ${states:-unknown} states in $((end - start)) s"

if [ "$status" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "run_model: $name FAILED (exit $status), see $log" >&2
    exit 1
fi
