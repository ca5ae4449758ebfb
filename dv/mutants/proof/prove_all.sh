#!/usr/bin/env bash
# Usage: dv/mutants/proof/prove_all.sh [--jobs N] [ID...]
# Proves the rows of dv/mutants/proofs.tsv on single-fault copies of rtl/, without their tests,
# and prints each row's verdict with its wall and processor seconds. Without IDs every row runs.
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 2
table=dv/mutants/mutants.tsv
proofs=dv/mutants/proofs.tsv
out=${PROOF_OUT:-build/proofs}
jobs=${PROOF_JOBS:-2}
ids=()

while [ $# -gt 0 ]; do
  case $1 in
    --jobs)
      jobs=$2
      shift
      ;;
    -*)
      echo "prove_all: unknown option $1" >&2
      exit 2
      ;;
    *) ids+=("$1") ;;
  esac
  shift
done
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(awk -F'\t' '!/^#/ && $1 ~ /^M[0-9]+$/ { print $1 }' "$proofs")

# ONE ROW
# The fault is applied as dv/mutants/run.sh applies it, found again by its text if its line moved.
prove_one() {
  local id=$1 dir=$out/$1 row file line old new text matches
  rm -rf "$dir"
  mkdir -p "$dir"
  row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
  if [ -z "$row" ]; then
    echo "error no row for $id in $table" >"$dir/result"
    return
  fi
  IFS=$'\t' read -r _ file line _ _ old new _ <<<"$row"
  cp -r rtl "$dir/rtl"
  rm -rf "$dir/rtl/${file#rtl/}"
  text=$(sed -n "${line}p" "$file")
  if [ "$text" != "$old" ]; then
    matches=$(OLD="$old" awk '$0 == ENVIRON["OLD"] { print NR }' "$file")
    if [ -n "$matches" ] && [ "$(echo "$matches" | wc -l)" -eq 1 ]; then
      line=$matches
    else
      echo "error stale line $file:$line no longer holds the drawn text" >"$dir/result"
      return
    fi
  fi
  NEW="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$file" \
    >"$dir/rtl/${file#rtl/}"
  if cmp -s "$file" "$dir/rtl/${file#rtl/}"; then
    echo "error the fault leaves $file unchanged" >"$dir/result"
    return
  fi
  if verdict=$(dv/mutants/proof/prove.sh "$id" "$dir/rtl" "$dir/proof"); then
    echo "proved $verdict" >"$dir/result"
  else
    echo "failed $verdict" >"$dir/result"
  fi
  rm -rf "$dir/rtl"
}

# RUN
mkdir -p "$out"
running=0
for id in "${ids[@]}"; do
  (
    start=$SECONDS
    prove_one "$id"
    echo $((SECONDS - start)) >"$out/$id/seconds"
    # times runs in this shell, so that it counts every child of the row
    times >"$out/$id/times"
    awk 'END { n = 0; for (k = 1; k <= 2; k++) { split($k, t, /[ms]/); n += t[1] * 60 + t[2] } printf "%.0f\n", n }' \
      "$out/$id/times" >"$out/$id/cpu"
  ) &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# REPORT
failed=0
total_seconds=0
total_cpu=0
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "error no result")
  seconds=$(cat "$out/$id/seconds" 2>/dev/null || echo 0)
  cpu=$(cat "$out/$id/cpu" 2>/dev/null || echo 0)
  total_seconds=$((total_seconds + seconds))
  total_cpu=$((total_cpu + cpu))
  [ "${result%% *}" = proved ] || failed=$((failed + 1))
  printf '%s %s (%s s, cpu %s s)\n' "$id" "$result" "$seconds" "$cpu"
done
echo "proofs: $((${#ids[@]} - failed)) proved, $failed not proved, $total_seconds s, cpu $total_cpu s"
[ "$failed" -eq 0 ]
