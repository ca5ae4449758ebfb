#!/usr/bin/env bash
# Usage: dv/mutants/proof/prove.sh ID MUTATED_RTL OUT_DIR
# Proves a mutant equivalent to the original on a miter of the two, as set in
# dv/mutants/proofs.tsv, by k-induction or by the row's engine. Exits 0 only when both the
# proof and its cover check pass.
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/mutants/proof
table=$root/dv/mutants/proofs.tsv
id=$1
gate_rtl=$(cd "$2" && pwd)
out=$3
timeout_seconds=${PROOF_TIMEOUT:-1200}

for tool in yosys sby yices-smt2 python3; do
  if ! command -v $tool >/dev/null; then
    echo "prove: missing tool $tool"
    exit 1
  fi
done

row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
if [ -z "$row" ]; then
  echo "prove: no row for $id in $table"
  exit 2
fi
IFS=$'\t' read -r _ top build depth relax guard sizes outputs mapping assumption invariant split ghost engine \
  <<<"$row"
[ "$sizes" = - ] && sizes=""
[ "${outputs:--}" = - ] && outputs=""
[ "${mapping:--}" = - ] && mapping=""
[ "${assumption:--}" = - ] && assumption=""
[ "${invariant:--}" = - ] && invariant=""
[ "${split:--}" = - ] && split=""
[ "${ghost:--}" = - ] && ghost=""
[ "${engine:--}" = - ] && engine="smtbmc yices"

# Only unbounded engines, because a bounded check proves nothing.
case $engine in
  "smtbmc "* | "smtbmc") ;;
  "abc pdr" | "abc pdr "*) ;;
  *)
    echo "prove: engine '$engine' is not an unbounded proof engine"
    exit 1
    ;;
esac
case $engine in
  abc*) method="$engine" ;;
  *) method="k-induction depth $depth with ${engine#smtbmc }" ;;
esac

rm -rf "$out"
mkdir -p "$out"
cd "$out" || exit 2

# BOTH SIDES, FLATTENED
# Reduced sizes replace localparam values of emb_defs.vh on both sides.
for side in gold gate; do
  rtl=$root/rtl
  [ $side = gate ] && rtl=$gate_rtl
  mkdir -p $side-include
  cp "$rtl/include/emb_defs.vh" $side-include/
  for size in ${sizes//,/ }; do
    if ! grep -Eq "^localparam ${size%%=*} +=" $side-include/emb_defs.vh; then
      echo "prove: no localparam ${size%%=*} in emb_defs.vh"
      exit 1
    fi
    sed -i -E "s/^(localparam ${size%%=*} +=) *[^;]*;/\1 ${size#*=};/" $side-include/emb_defs.vh
  done
  if ! yosys -q -l $side.log -c "$here/prep.tcl" -- "$rtl" "$build" "$top" ${side}_raw.json \
    "$(pwd)/$side-include" >/dev/null 2>&1; then
    echo "prove: yosys failed on the $side side, see $out/$side.log"
    exit 1
  fi
done

if ! python3 "$here/miter.py" gold_raw.json gate_raw.json "$top" "$relax" "$guard" . "${outputs:--}" \
  "${mapping:--}" "${assumption:--}" "${invariant:--}" "${split:--}" "${ghost:--}" >miter.log 2>&1; then
  echo "prove: $(tail -n 1 miter.log)"
  exit 1
fi
rm -f gold_raw.json gate_raw.json

# The miter is read and flattened once, and both tasks start from it. The time limit covers
# this step and SymbiYosys together.
start=$SECONDS
timeout "$timeout_seconds" yosys -q -l miter_yosys.log -p "read_json gold.json; read_json gate.json; \
  read -formal proof_top.sv; prep -flatten -top proof_top; opt -full; write_rtlil miter.il" >/dev/null 2>&1
rc=$?
rm -f gold.json gate.json
if [ $rc -eq 124 ]; then
  echo "prove: no result within ${timeout_seconds} s"
  exit 1
elif [ $rc -ne 0 ]; then
  echo "prove: yosys failed on the miter, see $out/miter_yosys.log"
  exit 1
fi

# PROOF AND COVER
# The cover task shows that the reset and start assumptions leave traces to check. It runs on
# smtbmc, because PDR does not cover.
cat >proof.sby <<EOF
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth $depth
cover: mode cover
cover: depth 7

[engines]
prove: $engine
cover: smtbmc yices

[script]
read_rtlil miter.il

[files]
miter.il
EOF

left=$((timeout_seconds - (SECONDS - start)))
[ $left -gt 0 ] || left=1
timeout "$left" sby -f proof.sby >sby.log 2>&1
rc=$?
prove_status=$(cat proof_prove/status 2>/dev/null | awk '{ print $1 }')
cover_status=$(cat proof_cover/status 2>/dev/null | awk '{ print $1 }')
rm -f miter.il proof_*/src/miter.il proof_*/model/*.il proof_*/model/*.smt2 proof_*/model/*.aig
if [ $rc -eq 124 ]; then
  echo "prove: no result within ${timeout_seconds} s"
  exit 1
fi
if [ "$prove_status" != PASS ] || [ "$cover_status" != PASS ]; then
  echo "prove: proof ${prove_status:-none}, cover ${cover_status:-none}, see $out/sby.log"
  exit 1
fi
echo "proved by $(sed -n 1p miter.log | sed 's/^miter: //'), $method, $build build, $top${sizes:+ with $sizes}${outputs:+, $outputs}${mapping:+, mutated register as $mapping}${assumption:+, assuming $assumption}${invariant:+, with the invariant $invariant}${ghost:+, with the ghost $ghost}"
exit 0
