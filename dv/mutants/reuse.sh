#!/usr/bin/env bash
# Usage: reuse.sh REFERENCE_ROOT verilator --binary ARGS...
# Verilates as the arguments say, then compiles only the generated files that differ from
# those of the same build under REFERENCE_ROOT and takes the other objects from there.
set -uo pipefail

reference=$1
shift
tool=$1
shift

args=()
dir=""
top=""
jobs=1
makeflags=""
while [ $# -gt 0 ]; do
  case $1 in
    --binary) args+=(--main --exe --timing) ;;
    -Mdir)
      dir=$2
      args+=("$1" "$2")
      shift
      ;;
    --top-module)
      top=$2
      args+=("$1" "$2")
      shift
      ;;
    -j)
      jobs=$2
      args+=("$1" "$2")
      shift
      ;;
    -MAKEFLAGS)
      makeflags=$2
      shift
      ;;
    *) args+=("$1") ;;
  esac
  shift
done

if [ -z "$dir" ] || [ -z "$top" ]; then
  echo "reuse: -Mdir and --top-module are needed" >&2
  exit 2
fi

"$tool" "${args[@]}" || exit $?

# REUSE
# Make compares times, so a generated file equal to the reference's gets a time before the
# reference objects, and those get a time before every file that differs. A differing file is
# stamped with the present time, because on a loaded machine Verilator may have written it
# before the objects' time, and a stale precompiled header would then be taken.
# The makefiles may differ only in the folder that -CFLAGS names and in the relative paths
# of the C sources, which Verilator takes from their real paths behind the links.
ref=$reference/$dir
if [ -x "$ref/V$top" ] && [ "$ref" != "$PWD/$dir" ] &&
  cmp -s <(sed -e "s#$reference#$PWD#g" -e '/^  \(\.\.\/\)\+/d' "$ref/V$top.mk") \
    <(sed -e '/^  \(\.\.\/\)\+/d' "$dir/V$top.mk"); then
  now=$(date +%s)
  touch -d "@$((now - 20))" "$dir/V$top.mk"
  for file in "$dir"/*; do
    name=${file##*/}
    [ "$name" = "V$top.mk" ] && continue
    if [ -f "$ref/$name" ] && cmp -s "$file" "$ref/$name"; then
      touch -d "@$((now - 20))" "$file"
    else
      touch -d "@$now" "$file"
    fi
  done
  # An object is taken only when every file its dependency list names still exists. A fault
  # can change the number of generated files, and make stops on a missing prerequisite.
  for file in "$ref"/*.o "$ref"/*.gch; do
    [ -f "$file" ] || continue
    name=${file##*/}
    stem=${name%.o}
    stem=${stem%.gch}
    [ -f "$ref/$stem.d" ] || continue
    found=1
    for dep in $(tr '\n' ' ' <"$ref/$stem.d" | sed -e 's/\\ / /g' -e 's/^[^:]*://'); do
      case $dep in
        /*) [ -e "$dep" ] || found=0 ;;
        *) [ -e "$dir/$dep" ] || found=0 ;;
      esac
    done
    [ $found -eq 1 ] || continue
    cp "$file" "$ref/$stem.d" "$dir/"
    touch -d "@$((now - 10))" "$dir/$name" "$dir/$stem.d"
  done
fi

# shellcheck disable=SC2086
make -C "$dir" -f "V$top.mk" -j "$jobs" $makeflags "V$top"
