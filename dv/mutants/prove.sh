#!/usr/bin/env bash
# Prove a table row equivalent to the RTL with eqy, or with sby on the row's miter
set -euo pipefail

# Usage: dv/mutants/prove.sh <id> [full|split|lsu]
# The gold design is rtl/ and the gate design a copy with the row applied,
# both read with the build's defines. A row whose test is eqy:<build> is
# proved by eqy on the module of the row's file. A row whose test is
# sby:<build> is proved by sby on dv/mutants/<id>_miter.sv, or failing that
# dv/mutants/<module>_miter.sv, which compares the gold module with the copy,
# renamed <module>_mutant.
id=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv

IFS=$'\t' read -r _ file line old new test _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "${file:-}" ] || { echo "no row $id" >&2; exit 2; }

# The build defaults to the one the row's test names.
case $test in
  eqy:* | sby:*) build=${2:-${test#*:}} ;;
  *) build=${2:-full} ;;
esac
top=$(basename "$file" .v)
method=${test%%:*}
work=$root/build/mutants/$id-$method-$build

rm -rf "$work"
mkdir -p "$work/gate"
cp -r "$root/rtl" "$work/gate/rtl"
if [ "$(sed -n "${line}p" "$work/gate/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')" != "$old" ]; then
  echo "line $line of $file no longer holds the row" >&2
  exit 2
fi
awk -v at="$line" -v new="$new" 'FNR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new } { print }' \
  "$root/$file" >"$work/gate/$file"

# The build's sources under one read command, without the newline. The
# load-store unit's rows name the build lsu and read rtl/lsu.
sources() {
  local reader=$1 dir=$2
  if [ "$build" = lsu ]; then
    printf '%s -I%s/rtl/lsu' "$reader" "$dir"
    ls "$dir"/rtl/lsu/rq_lsu_*.v | tr '\n' ' ' | sed 's/^/ /'
  else
    printf '%s -I%s/rtl -I%s/rtl/%s' "$reader" "$dir" "$dir" "$build"
    ls "$dir"/rtl/rq_*.v | grep -v '/rq_top\.v$' | tr '\n' ' ' | sed 's/^/ /'
  fi
}

# sby on the row's miter. Registers without reset start at zero in both
# copies and undefined constants are tied to zero, so that scorr can merge
# the state the copies share before pdr runs.
# A row without a miter of its own uses its module's plain miter, which
# asserts only that every output matches.
if [ "$method" = sby ]; then
  sed -i "s/^module $top (/module ${top}_mutant (/" "$work/gate/$file"
  miter=$root/dv/mutants/${id}_miter.sv
  miter_top=rq_${id}_miter
  if [ ! -f "$miter" ]; then
    miter=$root/dv/mutants/${top}_miter.sv
    miter_top=${top}_miter
  fi
  {
    echo "[options]"
    echo "mode prove"
    echo
    echo "[engines]"
    echo "abc scorr; pdr"
    echo
    echo "[script]"
    sources read_slang "$root"
    echo " $work/gate/$file $miter --top $miter_top"
    echo "prep -top $miter_top"
    echo "flatten"
    echo "memory_map"
    echo "opt -fast"
    echo "techmap"
    echo "opt -fast"
    echo "setundef -zero -init"
  } >"$work/$id.sby"
  cd "$work"
  if timeout "${PROVE_TIMEOUT:-3600}" sby -f "$id.sby" >"$work/sby.log" 2>&1 &&
    grep -q 'DONE (PASS' "$work/sby.log"; then
    echo "$id equivalent ($build build, log $work/sby.log)"
  else
    echo "$id not proved equivalent ($build build, log $work/sby.log)"
    exit 1
  fi
  exit 0
fi

{
  echo "[gold]"
  sources "read -sv" "$root"
  echo
  echo "prep -top $top"
  echo
  echo "[gate]"
  sources "read -sv" "$work/gate"
  echo
  echo "prep -top $top"
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
} >"$work/$id.eqy"

cd "$work"
if eqy -f -j "${JOBS:-2}" "$id.eqy" >"$work/eqy.log" 2>&1 && grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
  echo "$id equivalent ($build build, log $work/eqy.log)"
else
  echo "$id not proved equivalent ($build build, log $work/eqy.log)"
  exit 1
fi
