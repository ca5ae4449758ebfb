#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [--all] [--jobs N] [ID...]
# Without arguments runs the rows of the units in dv/mutants/ci_units.list.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
proofs=dv/mutants/proofs.tsv
units_list=dv/mutants/ci_units.list
out=build/mutants
timeout_seconds=${MUTANT_TIMEOUT:-1800}
jobs=${MUTANT_JOBS:-2}
all=0
ids=()

while [ $# -gt 0 ]; do
  case $1 in
    --all) all=1 ;;
    --jobs)
      jobs=$2
      shift
      ;;
    -*)
      echo "run: unknown option $1" >&2
      exit 2
      ;;
    *) ids+=("$1") ;;
  esac
  shift
done

if [ ! -f "$table" ]; then
  echo "run: no mutant table $table"
  echo "mutants: 0 killed, 0 survived"
  exit 1
fi

# ROW SELECTION
rows() {
  awk -F'\t' '!/^#/ && $1 ~ /^M[0-9]+$/' "$table"
}

listed_units() {
  [ -f "$units_list" ] && sed 's/#.*//' "$units_list" | awk 'NF { print $1 }'
}

mkdir -p "$out"
selected=$out/selected.tsv
if [ ${#ids[@]} -gt 0 ]; then
  rows | awk -F'\t' -v want="${ids[*]}" 'BEGIN { n = split(want, w, " "); for (k = 1; k <= n; k++) keep[w[k]] = 1 } keep[$1]' >"$selected"
elif [ $all -eq 1 ]; then
  rows >"$selected"
else
  units=$(listed_units | tr '\n' ' ')
  if [ -z "$units" ]; then
    echo "run: no unit is listed in $units_list, so no mutant runs"
    echo "mutants: 0 killed, 0 survived"
    exit 0
  fi
  rows | awk -F'\t' -v want="$units" 'BEGIN { n = split(want, w, " "); for (k = 1; k <= n; k++) keep[w[k]] = 1 } keep[$4]' >"$selected"
  for unit in $units; do
    if ! awk -F'\t' -v u="$unit" '$4 == u { found = 1 } END { exit !found }' "$selected"; then
      echo "run: unit $unit is listed in $units_list but has no rows"
      echo "mutants: 0 killed, 0 survived"
      exit 1
    fi
  done
fi

if [ ! -s "$selected" ]; then
  echo "run: no rows selected"
  echo "mutants: 0 killed, 0 survived"
  exit 1
fi

# ONE MUTANT
# Writes build/mutants/<id>/result as a status word and a detail.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id entry module build target rc text verdict

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  for entry in * .[!.]*; do
    case $entry in
      rtl | build | .git | '.[!.]*') ;;
      *) ln -s "$root/$entry" "$dir/$entry" ;;
    esac
  done

  # apply the fault, checking that the line is still the drawn one
  # Edits above a drawn line move it, so a line that moved is found again by
  # its text when that text occurs exactly once in the file.
  text=$(sed -n "${line}p" "$dir/$file" 2>/dev/null)
  if [ -f "$dir/$file" ] && [ "$text" != "$old" ]; then
    matches=$(OLD="$old" awk '$0 == ENVIRON["OLD"] { print NR }' "$dir/$file")
    if [ -n "$matches" ] && [ "$(echo "$matches" | wc -l)" -eq 1 ]; then
      line=$matches
      text=$old
    fi
  fi
  if [ ! -f "$dir/$file" ] || [ "$text" != "$old" ]; then
    echo "stale line $file:$line no longer holds the drawn text" >"$dir/result"
    return
  fi
  NEW="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$file" \
    >"$dir/$file"

  case $test in
    unit-*:*)
      build=${test##*:}
      target="-f dv/unit/units.mk test-${test%%:*} UNIT_BUILDS=$build"
      ;;
    top:*)
      build=${test##*:}
      target="test-top-$build"
      ;;
    *)
      echo "error unknown test '$test'" >"$dir/result"
      return
      ;;
  esac

  # build check on the mutated file alone
  module=$(sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$dir/$file" | head -n 1)
  if ! (cd "$dir" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
    +incdir+rtl/include +incdir+rtl/build/"$build" -y rtl/units -y rtl/common -y rtl/fp \
    --top-module "$module" "$file") >"$dir/lint.log" 2>&1; then
    echo "build_error see $dir/lint.log" >"$dir/result"
    return
  fi

  # shellcheck disable=SC2086
  timeout "$timeout_seconds" make --no-print-directory -C "$dir" $target >"$dir/test.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then
    # A survivor with a proof row is equivalent only if its proof passes.
    if awk -F'\t' -v id="$id" '!/^#/ && $1 == id { found = 1 } END { exit !found }' "$proofs"; then
      if verdict=$(dv/mutants/proof/prove.sh "$id" "$dir/rtl" "$dir/proof"); then
        echo "proved $verdict" >"$dir/result"
      else
        echo "survived the test passed and the proof did not ($verdict)" >"$dir/result"
      fi
    else
      echo "survived the test passed" >"$dir/result"
    fi
  elif [ $rc -eq 124 ]; then
    echo "timeout wall-clock limit of ${timeout_seconds} s, no kill" >"$dir/result"
  elif [ $rc -gt 128 ]; then
    echo "error the test run was stopped by signal $((rc - 128)), no kill" >"$dir/result"
  elif grep -Eq '\(exit 124,|wall-clock time-out' "$dir/test.log"; then
    echo "timeout the test hit its wall-clock limit, no kill" >"$dir/result"
  elif grep -Eq 'build error|^build [a-z]+: FAILED' "$dir/test.log"; then
    echo "build_error see $dir/test.log" >"$dir/result"
  else
    verdict=$(grep -m 1 -E '^FAIL |Assertion|watchdog' "$dir/test.log")
    echo "killed ${verdict:-exit code $rc}" >"$dir/result"
  fi
}

# Keeps the logs of a mutant and drops its copy and build, unless MUTANT_KEEP=1.
tidy_one() {
  local dir=$out/$1
  [ "${MUTANT_KEEP:-0}" = 1 ] && return
  if [ -d "$dir/build" ]; then
    (cd "$dir" && find build -name '*.log' | while IFS= read -r log; do
      mkdir -p "logs/$(dirname "$log")"
      cp "$log" "logs/$log"
    done)
  fi
  rm -rf "$dir/rtl" "$dir/build"
  find "$dir" -maxdepth 1 -type l -delete
}

# RUN
running=0
while IFS=$'\t' read -r id file line unit class old new test; do
  (
    start=$SECONDS
    run_one "$id" "$file" "$line" "$old" "$new" "$test"
    tidy_one "$id"
    echo $((SECONDS - start)) >"$out/$id/seconds"
  ) &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done <"$selected"
wait

# REPORT
declare -A unit_seconds unit_rows
killed=0
proved=0
survived=0
unwaived=0
broken=0
while IFS=$'\t' read -r id file line unit class old new test; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "error no result")
  status=${result%% *}
  detail=${result#* }
  waiver=""
  if [ -f "$waivers" ]; then
    waiver=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id { print $2; exit }' "$waivers")
  fi
  case $status in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    survived | timeout)
      survived=$((survived + 1))
      if [ -n "$waiver" ]; then
        detail="$detail (waived: $waiver)"
      else
        unwaived=$((unwaived + 1))
      fi
      ;;
    *) broken=$((broken + 1)) ;;
  esac
  seconds=$(cat "$out/$id/seconds" 2>/dev/null || echo 0)
  unit_seconds[$unit]=$((${unit_seconds[$unit]:-0} + seconds))
  unit_rows[$unit]=$((${unit_rows[$unit]:-0} + 1))
  printf '%s %-11s %s:%s %s %s %s (%s s): %s\n' "$id" "$status" "$file" "$line" "$unit" "$class" "$test" \
    "$seconds" "$detail"
done <"$selected"

# Time per unit is the sum over its rows, each run on its own, so the wall time of a run is
# about this sum over the number of jobs.
for unit in "${!unit_rows[@]}"; do
  echo "run: $unit ${unit_rows[$unit]} rows, ${unit_seconds[$unit]} s"
done | sort

if [ "$broken" -gt 0 ]; then
  echo "run: $broken rows did not build, no longer match their line, or could not run"
fi
echo "mutants: $killed killed, $proved proved equivalent, $survived survived"
[ "$unwaived" -eq 0 ] && [ "$broken" -eq 0 ]
