#!/usr/bin/env bash
# Prove a table row equivalent to the RTL with eqy
set -euo pipefail

# Usage: dv/mutants/prove.sh <id> [full|split]
# The gold design is rtl/ and the gate design a copy with the row applied,
# both read with the build's defines. The top is the module of the row's file.
id=$1
build=${2:-full}
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
work=$root/build/mutants/$id-eqy-$build

IFS=$'\t' read -r _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "${file:-}" ] || { echo "no row $id" >&2; exit 2; }
top=$(basename "$file" .v)

rm -rf "$work"
mkdir -p "$work/gate"
cp -r "$root/rtl" "$work/gate/rtl"
if [ "$(sed -n "${line}p" "$work/gate/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')" != "$old" ]; then
  echo "line $line of $file no longer holds the row" >&2
  exit 2
fi
awk -v at="$line" -v new="$new" 'FNR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new } { print }' \
  "$root/$file" >"$work/gate/$file"

sources() {
  local dir=$1
  printf 'read -sv -I%s/rtl -I%s/rtl/%s' "$dir" "$dir" "$build"
  ls "$dir"/rtl/rq_*.v | grep -v '/rq_top\.v$' | tr '\n' ' ' | sed 's/^/ /'
  echo
}

{
  echo "[gold]"
  sources "$root"
  echo "prep -top $top"
  echo
  echo "[gate]"
  sources "$work/gate"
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
