#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [--top] [--slow] [--per-row] [--keep-schema] [--jobs N] [ID...]
# Without arguments runs every row of dv/mutants/mutants.tsv but those of dv/mutants/slow.tsv,
# which --slow runs alone. --top runs the rows whose test is top-level, and --per-row builds
# every row on its own copy instead of from the schema.
# --keep-schema runs the rows again on the schema builds of the last run of the same selection.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
known_survivors=dv/mutants/known_survivors.tsv
proofs=dv/mutants/proofs.tsv
top_tests=dv/mutants/top_tests.tsv
slow=dv/mutants/slow.tsv
out=build/mutants
timeout_seconds=${MUTANT_TIMEOUT:-1800}
build_timeout=${MUTANT_BUILD_TIMEOUT:-7200}
jobs=${MUTANT_JOBS:-2}
top_jobs=${MUTANT_TOP_JOBS:-$jobs}
unit_opt=${MUTANT_UNIT_OPT:-"-O0"}
top_lock=${MUTANT_TOP_LOCK:-}
top=0
slow_only=0
per_row=0
keep_schema=0
ids=()

while [ $# -gt 0 ]; do
  case $1 in
    --top) top=1 ;;
    --slow) slow_only=1 ;;
    --per-row) per_row=1 ;;
    --keep-schema) keep_schema=1 ;;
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
  echo "mutants: 0 killed, 0 proved equivalent, 0 survived"
  exit 1
fi

# ROW SELECTION
rows() {
  awk -F'\t' '!/^#/ && $1 ~ /^M[0-9]+$/' "${1:-$table}"
}

# The rows whose id is one of the given ids, or with 0 after them, the rows whose id is not
with_ids() {
  awk -F'\t' -v want="$1" -v inside="${2:-1}" 'BEGIN { n = split(want, w, " "); for (k = 1; k <= n; k++) listed[w[k]] = 1 }
    ($1 in listed) == inside'
}

# Rows of slow.tsv run only in make mutants-slow, and a run without ids keeps them apart.
slow_ids=$(rows "$slow" 2>/dev/null | cut -f1 | paste -sd' ' -)

# A held row that left the table must leave slow.tsv too, or it would silently run nowhere.
for id in $slow_ids; do
  if [ -z "$(rows | with_ids "$id")" ]; then
    echo "run: $id of $slow is not a row of $table"
    echo "mutants: 0 killed, 0 proved equivalent, 0 survived"
    exit 1
  fi
done

# The second field of a row's line in a table of ids, empty when the row or the table is absent
field_of() {
  [ -f "$1" ] && awk -F'\t' -v id="$2" '!/^#/ && $1 == id { print $2; exit }' "$1"
}

# A run of its own selection, so that two runs can share build/mutants.
mkdir -p "$out"
selected=$(mktemp "$out/selected.XXXXXX")
trap 'rm -f "$selected"' EXIT
if [ ${#ids[@]} -gt 0 ]; then
  rows | with_ids "${ids[*]}" >"$selected"
elif [ $slow_only -eq 1 ]; then
  rows | with_ids "$slow_ids" | awk -F'\t' -v top=$top 'top == 0 || $8 ~ /^top:/' >"$selected"
elif [ $top -eq 1 ]; then
  rows | with_ids "$slow_ids" 0 | awk -F'\t' '$8 ~ /^top:/' >"$selected"
else
  rows | with_ids "$slow_ids" 0 >"$selected"
fi

# The schema tree of this selection, with the logs of its builds, so that a top-level run
# and a run of chosen rows can go on beside a whole run. MUTANT_SCHEMA may name another.
schema=$out/schema
[ $top -eq 1 ] && schema=$out/schema-top
[ $slow_only -eq 1 ] && schema=$out/schema-slow
[ ${#ids[@]} -gt 0 ] && schema=$out/schema-rows
schema=${MUTANT_SCHEMA:-$schema}
logs=$schema/runlog

if [ ! -s "$selected" ]; then
  echo "run: no rows selected"
  echo "mutants: 0 killed, 0 proved equivalent, 0 survived"
  exit 1
fi

# Processor seconds of this shell's children, which a loaded machine changes less than wall time.
# times runs in the calling shell, because in a pipe it would count only its own children.
cpu_seconds() {
  awk 'END { n = 0; for (k = 1; k <= 2; k++) { split($k, t, /[ms]/); n += t[1] * 60 + t[2] } printf "%.0f\n", n }' "$1"
}

# UNIT TESTBENCHES
# The testbenches of make test-unit-NAME whose sources hold the mutated file. The others
# build and run exactly as without the fault, so they are left out. Testbench code is
# compiled at MUTANT_UNIT_OPT (-O0 unless set), which builds in about half the time.
unit_benches() {
  awk -v target="test-$1:" '
    index($0, target) == 1 && $0 ~ /:[[:space:]]*$/ { inside = 1; next }
    inside && /^\t/ { print; next }
    { inside = 0 }' dv/unit/units.mk |
    sed -n 's/.*\$(call unit_test,\([a-z0-9_]*\),\([A-Za-z0-9_]*\),\$(\([A-Z0-9_]*\))).*/\1 \2 \3/p'
}

# bench, top module and source variable of each testbench of NAME that compiles FILE
benches_of() {
  local name=$1 file=$2 bench tb variable sources source
  while read -r bench tb variable; do
    sources=$(make -s --no-print-directory -f dv/mutants/bench.mk mutant-sources \
      MUTANT_SOURCES="$variable" 2>/dev/null)
    for source in $sources; do
      if [ "$source" = "$file" ]; then
        echo "$bench $tb $variable"
        break
      fi
    done
  done < <(unit_benches "$name")
}

# OBJECT REUSE
# Each testbench is built once without a fault under build/mutants/reference, and a build of
# a fault or of the schema takes from there the objects of every generated file left unchanged.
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

# Top-level reference build, made with the first test of a list when the tree has none.
# shellcheck disable=SC2016,SC2086
make_top_reference() {
  local build=$1 first=$2
  (cd "$reference" && flock "$root/$out/top.lock" sh -c '[ -x "$0" ] || exec "$@"' \
    "build/$build/obj/Vemb_tb" $top_lock timeout "$timeout_seconds" \
    "${PYTHON:-python3}" dv/run_tests.py --build "$build" --only "$first" -j 3) \
    >>"$root/$out/reference-$build.log" 2>&1
}

top_list() {
  awk -F'\t' -v unit="$1" -v build="$2" '!/^#/ && $1 == unit && $2 == build { print $3; exit }' "$top_tests"
}

# ONE FAULT ON ITS OWN COPY
# Builds the testbenches of make test-NAME that hold the file from the row's copy and runs
# them one after the other until one fails.
run_unit() {
  local dir=$1 file=$2 name=$3 build=$4
  local start=$SECONDS used=0 left rc begin bench tb variable

  while read -r bench tb variable; do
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
  done < <(cd "$dir" && benches_of "$name" "$file")

  if [ $used -eq 0 ]; then
    echo "no testbench of make test-$name has $file among its sources" >>"$dir/test.log"
    return 3
  fi
  return 0
}

# Builds the row's copy with the first test of its unit's list and runs the rest one at a
# time, stopping at the first failure. The build waits for build/mutants/top.lock, so one
# top-level build of mutants runs at a time, and for MUTANT_TOP_LOCK when that names a
# machine-wide lock command.
run_top() {
  local dir=$1 unit=$2 build=$3 tests name rc
  tests=$(top_list "$unit" "$build")
  if [ -z "$tests" ]; then
    echo "no top-level tests for $unit on the $build build in $top_tests" >>"$dir/test.log"
    return 3
  fi
  make_top_reference "$build" "${tests%%,*}"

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

# ONE FAULT FROM THE SCHEMA
# The row runs the schema's binaries with +EMB_MUTANT=N, against the same testbenches and
# tests as on its own copy and with the same stop at the first failure.
run_schema_unit() {
  local dir=$1 file=$2 name=$3 build=$4 number=$5
  local start=$SECONDS used=0 left rc bench tb variable

  while read -r bench tb variable; do
    used=$((used + 1))
    if [ ! -x "$schema/build/unit/$bench-$build/V$tb" ]; then
      echo "the schema has no $tb build for $build" >>"$dir/test.log"
      return 3
    fi
    # The unit_test recipe runs a binary linked into the row's folder, and the build step
    # is left out (UNIT_VERILATOR=true).
    mkdir -p "$dir/unit/$bench-$build"
    ln -sfn "$root/$schema/build/unit/$bench-$build/V$tb" "$dir/unit/$bench-$build/V$tb"
    left=$((timeout_seconds - (SECONDS - start)))
    [ $left -gt 0 ] || return 124
    timeout "$left" make --no-print-directory -C "$schema" -f dv/mutants/bench.mk mutant-bench \
      MUTANT_BENCH="$bench" MUTANT_TOP="$tb" MUTANT_SOURCES="$variable" UNIT_BUILDS="$build" \
      UNIT_DIR="$root/$dir/unit" UNIT_VERILATOR=true UNIT_PLUSARGS="+EMB_MUTANT=$number" \
      >>"$dir/test.log" 2>&1
    rc=$?
    [ $rc -eq 0 ] || return $rc
  done < <(cd "$schema" && benches_of "$name" "$file")

  if [ $used -eq 0 ]; then
    echo "no testbench of make test-$name has $file among its sources" >>"$dir/test.log"
    return 3
  fi
  return 0
}

run_schema_top() {
  local dir=$1 id=$2 unit=$3 build=$4 number=$5 tests name rc start=$SECONDS left
  tests=$(top_list "$unit" "$build")
  if [ -z "$tests" ]; then
    echo "no top-level tests for $unit on the $build build in $top_tests" >>"$dir/test.log"
    return 3
  fi
  if [ ! -x "$schema/build/$build/obj/Vemb_tb" ]; then
    echo "the schema has no top-level $build build" >>"$dir/test.log"
    return 3
  fi
  # the row's logs go to a folder of its own beside the schema build, which holds a link to it
  mkdir -p "$schema/build/$build-$id"
  ln -sfn "../$build/obj" "$schema/build/$build-$id/obj"
  for name in $(echo "$tests" | tr ',' ' '); do
    left=$((timeout_seconds - (SECONDS - start)))
    [ $left -gt 0 ] || return 124
    (cd "$schema" && timeout "$left" "${PYTHON:-python3}" dv/run_tests.py --build "$build" \
      --dir "$build-$id" --no-build --only "$name" -j 1 --plusarg "+EMB_MUTANT=$number") \
      >>"$dir/test.log" 2>&1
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
# Writes build/mutants/<id>/result as a status word and a detail. Every row is applied alone
# to its own copy, which the build checks and a proof read, whether or not it runs from the
# schema.
run_one() {
  local id=$1 file=$2 line=$3 unit=$4 old=$5 new=$6 test=$7
  local dir=$out/$id module build rc text verdict mode number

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

  mode=single
  [ $per_row -eq 1 ] || mode=$(field_of "$schema/schema.tsv" "$id")
  number=$((10#${id#M}))
  : >"$dir/test.log"
  if [ "$mode" = schema ] && ! wait_builds "$dir" "$file" "${test%%:*}" "$build"; then
    echo "error the schema build of this row failed its run with no row selected" >"$dir/result"
    return
  fi
  case $mode:${test%%:*} in
    schema:top) run_schema_top "$dir" "$id" "$unit" "$build" "$number" ;;
    schema:*) run_schema_unit "$dir" "$file" "${test%%:*}" "$build" "$number" ;;
    single:top) run_top "$dir" "$unit" "$build" ;;
    single:*) run_unit "$dir" "$file" "${test%%:*}" "$build" ;;
    *)
      echo "error the schema gives $id no mode" >"$dir/result"
      return
      ;;
  esac
  rc=$?
  echo "$mode" >"$dir/mode"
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
  local id=$1 dir=$out/$1 build
  [ "${MUTANT_KEEP:-0}" = 1 ] && return
  if [ -d "$dir/build" ]; then
    (cd "$dir" && find build -name '*.log' | while IFS= read -r log; do
      mkdir -p "logs/$(dirname "$log")"
      cp "$log" "logs/$log"
    done)
  fi
  for build in large small; do
    if [ -d "$schema/build/$build-$id" ]; then
      mkdir -p "$dir/logs/$build"
      cp -r "$schema/build/$build-$id/logs/." "$dir/logs/$build/" 2>/dev/null
      rm -rf "$schema/build/$build-$id"
    fi
  done
  rm -rf "$dir/rtl" "$dir/build"
  find "$dir" -maxdepth 1 -type l -delete
  [ -d "$dir/unit" ] && find "$dir/unit" -type l -delete
}

# Runs a command in the background, at most $jobs at a time.
running=0
spawn() {
  "$@" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
}

# SCHEMA
# One copy of rtl/ holds every selected row behind +EMB_MUTANT=N, and each testbench is built
# from it once. A row that has no form on its own line is built alone from its own copy.
# The reference tree stays from run to run while its rtl/ is the same.
if [ -z "${MUTANT_REFERENCE:-}" ] && ! diff -rq rtl "$out/reference/rtl" >/dev/null 2>&1; then
  make_tree "$out/reference"
fi
failed_builds=$logs/failed
if [ $keep_schema -eq 1 ] && [ -f "$schema/schema.tsv" ]; then
  echo "run: rows run on the schema builds of the last run in $schema"
else
  keep_schema=0
  make_tree "$schema"
  rm -rf "$schema/rtl"
  mkdir -p "$logs"
  : >"$failed_builds"
fi
if [ $per_row -eq 0 ] && [ $keep_schema -eq 0 ]; then
  if ! "${PYTHON:-python3}" dv/mutants/schema.py --out "$schema" $(cut -f1 "$selected") \
    >"$logs/schema.log" 2>&1; then
    cat "$logs/schema.log"
    echo "run: the schema could not be written, see $logs/schema.log"
    echo "mutants: 0 killed, 0 proved equivalent, 0 survived"
    exit 1
  fi
  grep -E '^schema: ' "$logs/schema.log" | sed 's/^schema: /run: schema: /'

  # testbenches and top-level builds that the schema rows need
  needs=$logs/needs
  : >"$needs"
  while IFS=$'\t' read -r id file line unit class old new test; do
    mode=$(field_of "$schema/schema.tsv" "$id")
    [ "$mode" = schema ] || continue
    build=${test##*:}
    if [ "${test%%:*}" = top ]; then
      echo "top $build $(top_list "$unit" "$build")" >>"$needs"
    else
      (cd "$schema" && benches_of "${test%%:*}" "$file") | sed "s/^/unit $build /" >>"$needs"
    fi
  done <"$selected"

  # Each build runs once with no row selected (EMB_MUTANT=0) and must pass exactly as the
  # unchanged RTL does, or none of its rows runs. A broken schema is never a kill.
  # A build takes the reference's objects where a finished one is there, as after make test,
  # but makes none, because the schema changes most design files and the reference would
  # cost about as much as the build itself.
  build_unit() {
    local build=$1 bench=$2 tb=$3 variable=$4 log=$logs/unit-$bench-$tb-$build start=$SECONDS
    if ! make --no-print-directory -C "$schema" -f dv/mutants/bench.mk mutant-bench \
      MUTANT_BENCH="$bench" MUTANT_TOP="$tb" MUTANT_SOURCES="$variable" UNIT_BUILDS="$build" \
      UNIT_OPT="$unit_opt" UNIT_VERILATOR="$reuse" UNIT_PLUSARGS="+EMB_MUTANT=0" >"$log.log" 2>&1; then
      echo "unit $build $bench $tb" >>"$failed_builds"
      echo fail >"$log.done"
    else
      echo pass >"$log.done"
    fi
    echo $((SECONDS - start)) >"$log.seconds"
    times >"$log.times"
  }

  # shellcheck disable=SC2086
  build_top() {
    local build=$1 tests=$2 log=$logs/top-$build start=$SECONDS
    if ! (cd "$schema" && flock "$root/$out/top.lock" $top_lock timeout "$build_timeout" \
      "${PYTHON:-python3}" dv/run_tests.py --build "$build" --only "$tests" -j "$top_jobs" \
      --reuse "$reference" --plusarg +EMB_MUTANT=0) >"$log.log" 2>&1; then
      echo "top $build" >>"$failed_builds"
      echo fail >"$log.done"
    else
      echo pass >"$log.done"
    fi
    echo $((SECONDS - start)) >"$log.seconds"
    times >"$log.times"
  }

  # The top-level builds go one after the other beside the rest, which they outlast, and
  # every row waits for the builds it runs on, so unit rows run while the top level builds.
  (
    for build in large small; do
      tests=$(awk -v build="$build" '$1 == "top" && $2 == build { print $3 }' "$needs" | tr ',' '\n' |
        awk 'NF && !seen[$0]++' | paste -sd, -)
      [ -n "$tests" ] && build_top "$build" "$tests"
    done
  ) &
  top_builds=$!
  while read -r build bench tb variable; do
    spawn build_unit "$build" "$bench" "$tb" "$variable"
  done < <(awk '$1 == "unit" { print $2, $3, $4, $5 }' "$needs" | sort -u)
fi

# Waits until the schema builds that a row runs on are done, and fails when one failed its
# run with no row selected. The time waited is left out of the row's time.
wait_builds() {
  local dir=$1 file=$2 name=$3 build=$4 begin=$SECONDS markers marker
  if [ "$name" = top ]; then
    markers=$logs/top-$build.done
  else
    markers=$( (cd "$schema" && benches_of "$name" "$file") |
      while read -r bench tb variable; do echo "$logs/unit-$bench-$tb-$build.done"; done)
  fi
  for marker in $markers; do
    while [ ! -f "$marker" ]; do
      sleep 10
    done
  done
  echo $((SECONDS - begin)) >"$dir/waited"
  for marker in $markers; do
    [ "$(cat "$marker")" = pass ] || return 1
  done
  return 0
}

# RUN
row_job() {
  local id=$1 file=$2 line=$3 unit=$4 old=$5 new=$6 test=$7 start=$SECONDS
  rm -f "$out/$id/result" "$out/$id/waited"
  run_one "$id" "$file" "$line" "$unit" "$old" "$new" "$test"
  tidy_one "$id"
  echo $((SECONDS - start - $(cat "$out/$id/waited" 2>/dev/null || echo 0))) >"$out/$id/seconds"
  times >"$out/$id/times"
  cpu_seconds "$out/$id/times" >"$out/$id/cpu"
}

# unit rows first, whose builds are done soonest
while IFS=$'\t' read -r id file line unit class old new test; do
  spawn row_job "$id" "$file" "$line" "$unit" "$old" "$new" "$test"
done < <(awk -F'\t' '$8 !~ /^top:/' "$selected"; awk -F'\t' '$8 ~ /^top:/' "$selected")
wait

# REPORT
declare -A unit_seconds unit_rows unit_cpu
killed=0
proved=0
survived=0
waived=0
known=0
unwaived=0
broken=0
while IFS=$'\t' read -r id file line unit class old new test; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "error no result")
  status=${result%% *}
  detail=${result#* }
  waiver=$(field_of "$waivers" "$id")
  case $status in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    survived | timeout)
      survived=$((survived + 1))
      known_reason=$(field_of "$known_survivors" "$id")
      if [ -n "$waiver" ]; then
        detail="$detail (waived: $waiver)"
        waived=$((waived + 1))
      elif [ -n "$known_reason" ]; then
        detail="$detail (known issue: $known_reason)"
        known=$((known + 1))
      else
        unwaived=$((unwaived + 1))
      fi
      ;;
    *) broken=$((broken + 1)) ;;
  esac
  seconds=$(cat "$out/$id/seconds" 2>/dev/null || echo 0)
  cpu=$(cat "$out/$id/cpu" 2>/dev/null || echo 0)
  mode=$(cat "$out/$id/mode" 2>/dev/null || echo -)
  unit_seconds[$unit]=$((${unit_seconds[$unit]:-0} + seconds))
  unit_rows[$unit]=$((${unit_rows[$unit]:-0} + 1))
  unit_cpu[$unit]=$((${unit_cpu[$unit]:-0} + cpu))
  printf '%s %-11s %s:%s %s %s %s %s (%s s, cpu %s s): %s\n' "$id" "$status" "$file" "$line" "$unit" "$class" \
    "$test" "$mode" "$seconds" "$cpu" "$detail"
done <"$selected"

# Time per unit is the sum over its rows, each run on its own, so the wall time of a run is
# about this sum over the number of jobs. The schema builds come on top, each with its run
# with no row selected.
for unit in "${!unit_rows[@]}"; do
  echo "run: $unit ${unit_rows[$unit]} rows, ${unit_seconds[$unit]} s, cpu ${unit_cpu[$unit]} s"
done | sort
for log in "$logs"/*.log; do
  [ -f "${log%.log}.times" ] || continue
  name=${log##*/}
  echo "run: schema build ${name%.log} $(cat "${log%.log}.seconds") s, cpu $(cpu_seconds "${log%.log}.times") s"
done
if [ -s "$failed_builds" ]; then
  sed 's/^/run: schema build failed with no row selected: /' "$failed_builds"
fi

if [ ${#ids[@]} -eq 0 ] && [ $slow_only -eq 0 ] && [ -n "$slow_ids" ]; then
  echo "mutants: $(echo "$slow_ids" | wc -w) rows left to make mutants-slow ($slow_ids)"
fi
if [ "$broken" -gt 0 ]; then
  echo "run: $broken rows did not build, no longer match their line, or could not run"
fi
echo "mutants: $killed killed, $proved proved equivalent, $survived survived ($waived waived, $known known issues)"
[ "$unwaived" -eq 0 ] && [ "$broken" -eq 0 ] && [ ! -s "$failed_builds" ]
