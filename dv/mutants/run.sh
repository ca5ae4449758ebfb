#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [--all | --top] [--jobs N] [ID...]
# Without arguments runs the rows of the units in dv/mutants/ci_units.list, apart from those
# held out in dv/mutants/ci_pending.list.
# --top runs every row whose test is top-level.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
proofs=dv/mutants/proofs.tsv
units_list=dv/mutants/ci_units.list
pending_list=dv/mutants/ci_pending.list
top_tests=dv/mutants/top_tests.tsv
out=build/mutants
timeout_seconds=${MUTANT_TIMEOUT:-1800}
jobs=${MUTANT_JOBS:-2}
unit_opt=${MUTANT_UNIT_OPT:-"-O0"}
top_lock=${MUTANT_TOP_LOCK:-}
all=0
top=0
ids=()

while [ $# -gt 0 ]; do
  case $1 in
    --all) all=1 ;;
    --top) top=1 ;;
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

# A run of its own selection, so that a top-level run and a unit run can share build/mutants.
mkdir -p "$out"
selected=$(mktemp "$out/selected.XXXXXX")
trap 'rm -f "$selected"' EXIT
if [ ${#ids[@]} -gt 0 ]; then
  rows | awk -F'\t' -v want="${ids[*]}" 'BEGIN { n = split(want, w, " "); for (k = 1; k <= n; k++) keep[w[k]] = 1 } keep[$1]' >"$selected"
elif [ $all -eq 1 ]; then
  rows >"$selected"
elif [ $top -eq 1 ]; then
  rows | awk -F'\t' '$8 ~ /^top:/' >"$selected"
else
  units=$(listed_units | tr '\n' ' ')
  if [ -z "$units" ]; then
    echo "run: no unit is listed in $units_list, so no mutant runs"
    echo "mutants: 0 killed, 0 survived"
    exit 0
  fi
  pending=$([ -f "$pending_list" ] && sed 's/#.*//' "$pending_list" | awk 'NF { print $1 }' | tr '\n' ' ')
  rows | awk -F'\t' -v want="$units" -v hold="$pending" '
    BEGIN {
      n = split(want, w, " "); for (k = 1; k <= n; k++) keep[w[k]] = 1
      n = split(hold, h, " "); for (k = 1; k <= n; k++) held[h[k]] = 1
    }
    keep[$4] && !held[$1]' >"$selected"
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

# UNIT TESTBENCHES
# Runs the testbenches of make test-unit-NAME whose sources hold the mutated
# file, one after the other until one fails. The others build and run exactly
# as without the fault, so they are left out. Testbench code is compiled at
# MUTANT_UNIT_OPT (-O0 unless set), which builds in about half the time.
unit_benches() {
  awk -v target="test-$1:" '
    index($0, target) == 1 && $0 ~ /:[[:space:]]*$/ { inside = 1; next }
    inside && /^\t/ { print; next }
    { inside = 0 }' dv/unit/units.mk |
    sed -n 's/.*\$(call unit_test,\([a-z0-9_]*\),\([A-Za-z0-9_]*\),\$(\([A-Z0-9_]*\))).*/\1 \2 \3/p'
}

# OBJECT REUSE
# Each testbench is built once without a fault under build/mutants/reference, and a row's
# build takes from there the objects of every generated file that the fault left unchanged.
# The reference's own run is cut off at once (UNIT_TIMEOUT=1), because only its objects serve.
# MUTANT_REFERENCE may name a tree whose build/unit holds finished builds at the same
# options, such as the checkout after make test, and nothing may rebuild them meanwhile.
reference=${MUTANT_REFERENCE:-$root/$out/reference}
reuse="$root/dv/mutants/reuse.sh $reference verilator"

make_reference() {
  local bench=$1 tb=$2 variable=$3 build=$4
  (
    flock 9
    [ -x "$reference/build/unit/$bench-$build/V$tb" ] && exit 0
    make --no-print-directory -C "$reference" -f dv/mutants/bench.mk mutant-bench \
      MUTANT_BENCH="$bench" MUTANT_TOP="$tb" MUTANT_SOURCES="$variable" UNIT_BUILDS="$build" \
      UNIT_OPT="$unit_opt" UNIT_TIMEOUT=1 UNIT_VERILATOR="$reuse" >/dev/null 2>&1
  ) 9>"$root/$out/$bench-$tb-$build.lock"
}

run_unit() {
  local dir=$1 file=$2 name=$3 build=$4
  local start=$SECONDS bench tb variable sources source used=0 left rc begin

  while read -r bench tb variable; do
    sources=$(cd "$dir" && make -s --no-print-directory -f dv/mutants/bench.mk mutant-sources \
      MUTANT_SOURCES="$variable" 2>/dev/null)
    for source in $sources; do
      [ "$source" = "$file" ] && break
    done
    [ "$source" = "$file" ] || continue
    used=$((used + 1))
    # the wall-clock limit leaves out the reference build and the wait for it
    begin=$SECONDS
    make_reference "$bench" "$tb" "$variable" "$build"
    start=$((start + SECONDS - begin))
    left=$((timeout_seconds - (SECONDS - start)))
    [ $left -gt 0 ] || return 124
    timeout "$left" make --no-print-directory -C "$dir" -f dv/mutants/bench.mk mutant-bench \
      MUTANT_BENCH="$bench" MUTANT_TOP="$tb" MUTANT_SOURCES="$variable" UNIT_BUILDS="$build" \
      UNIT_OPT="$unit_opt" UNIT_VERILATOR="$reuse" >>"$dir/test.log" 2>&1
    rc=$?
    [ $rc -eq 0 ] || return $rc
  done < <(unit_benches "$name")

  if [ $used -eq 0 ]; then
    echo "no testbench of make test-$name has $file among its sources" >>"$dir/test.log"
    return 3
  fi
  return 0
}

# TOP-LEVEL TESTS
# Builds the mutant with the first test of its unit's list and runs the rest
# one at a time, stopping at the first failure. The build waits for
# build/mutants/top.lock, so one top-level build of mutants runs at a time,
# and for MUTANT_TOP_LOCK when that names a machine-wide lock command.
# The build takes the objects of the generated files that the fault left
# unchanged from the reference tree's build/<build>, which the first row of
# a run builds there when it is missing.
run_top() {
  local dir=$1 unit=$2 build=$3 tests name rc
  tests=$(awk -F'\t' -v unit="$unit" -v build="$build" \
    '!/^#/ && $1 == unit && $2 == build { print $3; exit }' "$top_tests")
  if [ -z "$tests" ]; then
    echo "no top-level tests for $unit on the $build build in $top_tests" >>"$dir/test.log"
    return 3
  fi

  # shellcheck disable=SC2016,SC2086
  (cd "$reference" && flock "$root/$out/top.lock" sh -c '[ -x "$0" ] || exec "$@"' \
    "build/$build/obj/Vemb_tb" $top_lock timeout "$timeout_seconds" \
    "${PYTHON:-python3}" dv/run_tests.py --build "$build" --only "${tests%%,*}" -j 3) \
    >>"$root/$out/reference-$build.log" 2>&1

  # shellcheck disable=SC2086
  (cd "$dir" && flock "$root/$out/top.lock" $top_lock timeout "$timeout_seconds" \
    "${PYTHON:-python3}" dv/run_tests.py --build "$build" --only "${tests%%,*}" -j 3 \
    --reuse "$reference") >>"$dir/test.log" 2>&1
  rc=$?
  [ $rc -eq 0 ] || return $rc

  for name in $(echo "${tests#*,}" | tr ',' ' '); do
    [ "$name" = "${tests%%,*}" ] && continue
    (cd "$dir" && timeout "$timeout_seconds" "${PYTHON:-python3}" dv/run_tests.py --build "$build" \
      --no-build --only "$name" -j 1) >>"$dir/test.log" 2>&1
    rc=$?
    [ $rc -eq 0 ] || return $rc
  done
  return 0
}

# A copy of rtl/ beside links to everything else but build/
make_tree() {
  local dir=$1 entry
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  for entry in * .[!.]*; do
    case $entry in
      rtl | build | .git | '.[!.]*') ;;
      *) ln -s "$root/$entry" "$dir/$entry" ;;
    esac
  done
}

# ONE MUTANT
# Writes build/mutants/<id>/result as a status word and a detail.
run_one() {
  local id=$1 file=$2 line=$3 unit=$4 old=$5 new=$6 test=$7
  local dir=$out/$id module build rc text verdict

  make_tree "$dir"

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
    unit-*:* | top:*) build=${test##*:} ;;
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

  # slang rejects what Verilator only warns about, such as a constant index out of range
  if ! (cd "$dir" && slang --quiet --top emb_top -f "rtl/emb_$build.f") >"$dir/slang.log" 2>&1; then
    echo "build_error see $dir/slang.log" >"$dir/result"
    return
  fi

  # Yosys unrolls procedural loops, which slang leaves alone, so a loop that never ends fails
  # here as it fails make elab. The check counts only when the unmutated module passes it.
  if ! (cd "$dir" && yosys -q -l yosys.log -p "read_slang --top $module -f rtl/emb_$build.f") >/dev/null 2>&1; then
    if yosys -q -p "read_slang --top $module -f rtl/emb_$build.f" >/dev/null 2>&1; then
      echo "build_error see $dir/yosys.log" >"$dir/result"
    else
      echo "error yosys does not read $module without the fault either, see $dir/yosys.log" >"$dir/result"
    fi
    return
  fi

  : >"$dir/test.log"
  if [ "${test%%:*}" = top ]; then
    run_top "$dir" "$unit" "$build"
  else
    run_unit "$dir" "$file" "${test%%:*}" "$build"
  fi
  rc=$?
  if [ $rc -eq 3 ]; then
    echo "error $(tail -n 1 "$dir/test.log")" >"$dir/result"
    return
  fi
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
  elif grep -Eq '^FAIL [A-Za-z0-9_]+ build=[a-z]+ seed=' "$dir/test.log"; then
    # A unit testbench's own verdict, from its checks or its cycle watchdog, came before any
    # wall-clock limit that stopped the rest of the run, so the fault was caught.
    verdict=$(grep -m 1 -E '^FAIL [A-Za-z0-9_]+ build=[a-z]+ seed=' "$dir/test.log")
    echo "killed $verdict" >"$dir/result"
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
[ -n "${MUTANT_REFERENCE:-}" ] || make_tree "$out/reference"
running=0
while IFS=$'\t' read -r id file line unit class old new test; do
  (
    start=$SECONDS
    run_one "$id" "$file" "$line" "$unit" "$old" "$new" "$test"
    tidy_one "$id"
    echo $((SECONDS - start)) >"$out/$id/seconds"
    # processor seconds of the row, which a loaded machine changes less than its wall time
    # times runs in this shell, because in a pipe it would count only its own children
    times >"$out/$id/times"
    awk 'END { n = 0; for (k = 1; k <= 2; k++) { split($k, t, /[ms]/); n += t[1] * 60 + t[2] } printf "%.0f\n", n }' \
      "$out/$id/times" >"$out/$id/cpu"
  ) &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done <"$selected"
wait

# REPORT
declare -A unit_seconds unit_rows unit_cpu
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
  cpu=$(cat "$out/$id/cpu" 2>/dev/null || echo 0)
  unit_seconds[$unit]=$((${unit_seconds[$unit]:-0} + seconds))
  unit_rows[$unit]=$((${unit_rows[$unit]:-0} + 1))
  unit_cpu[$unit]=$((${unit_cpu[$unit]:-0} + cpu))
  printf '%s %-11s %s:%s %s %s %s (%s s, cpu %s s): %s\n' "$id" "$status" "$file" "$line" "$unit" "$class" \
    "$test" "$seconds" "$cpu" "$detail"
done <"$selected"

# Time per unit is the sum over its rows, each run on its own, so the wall time of a run is
# about this sum over the number of jobs.
for unit in "${!unit_rows[@]}"; do
  echo "run: $unit ${unit_rows[$unit]} rows, ${unit_seconds[$unit]} s, cpu ${unit_cpu[$unit]} s"
done | sort

if [ "$broken" -gt 0 ]; then
  echo "run: $broken rows did not build, no longer match their line, or could not run"
fi
echo "mutants: $killed killed, $proved proved equivalent, $survived survived"
[ "$unwaived" -eq 0 ] && [ "$broken" -eq 0 ]
