#!/usr/bin/env bash
# Usage: check.sh MODEL.m OUTDIR [SED_EXPR]
# Without SED_EXPR the model must be checked with no error. With it, the
# model is copied, the expression applied to the copy, and the copy must
# fail with an error found by the verifier.
set -u
model=$1
outdir=$2
edit=${3:-}
limit=${MODEL_TIMEOUT:-300}
threads=${MODEL_THREADS:-2}

for tool in rumur "${CC:-cc}" timeout; do
    if ! command -v "$tool" >/dev/null; then
        echo "FAIL $model: missing tool $tool"
        exit 1
    fi
done

name=$(basename "$model" .m)
mkdir -p "$outdir"
if [ -n "$edit" ]; then
    name="$name-$(printf '%s' "$edit" | cksum | cut -d' ' -f1)"
    sed -e "$edit" "$model" >"$outdir/$name.m"
    if cmp -s "$model" "$outdir/$name.m"; then
        echo "FAIL $name: the edit '$edit' changed nothing"
        exit 1
    fi
    src="$outdir/$name.m"
else
    src=$model
fi

log="$outdir/$name.log"
if ! rumur --quiet --threads "$threads" --output "$outdir/$name.c" "$src" >"$log" 2>&1 ||
   ! "${CC:-cc}" -std=gnu11 -O2 -mcx16 -o "$outdir/$name" "$outdir/$name.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL $name: does not build (log $log)"
    exit 1
fi

start=$(date +%s)
timeout "$limit" "$outdir/$name" >>"$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
states=$(grep -Eo '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | awk '{print $1}')

if [ "$status" -eq 124 ]; then
    echo "FAIL $name: time-out after $limit s"
    exit 1
fi
if [ -z "$edit" ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$log" && [ -n "$states" ]; then
        echo "PASS $name: no error, $states states, $seconds s"
        exit 0
    fi
    echo "FAIL $name: $(grep -m1 -E 'error|Error' "$log" || echo 'no verdict') (log $log)"
    exit 1
fi
if [ "$status" -ne 0 ] && grep -Eq '^[[:space:]]*[0-9]+ error\(s\) found' "$log"; then
    reason=$(grep -m1 -E 'Assertion failed|invariant .* failed|liveness property|deadlock|undefined|out-of-range' "$log" | sed -E 's/^[[:space:]]*//')
    echo "PASS $name: planted bug found ($reason) in $seconds s"
    exit 0
fi
echo "FAIL $name: planted bug not found (log $log)"
exit 1
