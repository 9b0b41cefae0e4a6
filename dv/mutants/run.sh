#!/usr/bin/env bash
# Run rows of dv/mutants/table.tsv, each against its own copy of rtl/
set -euo pipefail

# Usage: dv/mutants/run.sh all | ci | <id>..
# A row is killed when its test fails at run time ($error, an assertion or
# the watchdog). A build error, a time-out or a run that ends without a
# verdict is no kill and is reported as such.
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
work=$root/build/mutants
timeout_s=${MUTANT_TIMEOUT:-900}
jobs=${JOBS:-$(nproc)}
unset MAKEFLAGS MFLAGS MAKELEVEL

# apply one row to a fresh copy and run its test
run_row() {
  local id=$1 file line old new test ci kind operator
  IFS=$'\t' read -r _ file line old new test ci kind operator < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir/build"
  cp -r "$root/rtl" "$dir/rtl"
  for entry in Makefile tools dv syn; do
    ln -s "$root/$entry" "$dir/$entry"
  done
  [ -d "$root/build/progs" ] && ln -s "$root/build/progs" "$dir/build/progs"

  # The line may have moved since the draw, so fall back to a unique match.
  local target=$line
  if [ "$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')" != "$old" ]; then
    target=$(awk -v old="$old" '{ text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) } text == old { print FNR }' "$dir/$file")
    if [ "$(printf '%s\n' "$target" | grep -c .)" -ne 1 ]; then
      echo "not run (line gone)" >"$dir/verdict"
      return
    fi
  fi
  awk -v at="$target" -v new="$new" 'FNR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new } { print }' \
    "$dir/$file" >"$dir/mutated" && mv "$dir/mutated" "$dir/$file"

  local result name
  IFS=: read -r build name seed prog <<<"$test"
  if [ "$build" = unit ]; then
    result=build/test/unit.$name.result
  else
    result=build/test/$build.$name.$seed${prog:+.$prog}.result
  fi
  make -C "$dir" --no-print-directory RUN_TIMEOUT="$timeout_s" "$result" >"$dir/make.log" 2>&1 || true

  local verdict
  verdict=$(awk '{ print $1 }' "$dir/$result" 2>/dev/null || echo MISSING)
  case $verdict in
    FAIL)
      if grep -q 'exit=0$' "$dir/$result"; then
        echo "no kill (ended without a verdict)"
      else
        echo "killed"
      fi
      ;;
    PASS) echo "survived" ;;
    BUILD) echo "no kill (build error)" ;;
    TIMEOUT) echo "no kill (time-out after ${timeout_s} s)" ;;
    *) echo "not run ($verdict)" ;;
  esac >"$dir/verdict"
}

case ${1:-} in
  all) ids=$(awk -F'\t' '!/^#/ && NF >= 7 { print $1 }' "$table") ;;
  ci) ids=$(awk -F'\t' '!/^#/ && $7 == 1 { print $1 }' "$table") ;;
  run-row)
    run_row "$2"
    exit 0
    ;;
  "")
    echo "usage: $0 all | ci | <id>.." >&2
    exit 2
    ;;
  *) ids=$* ;;
esac

if [ -z "$ids" ]; then
  echo "no rows selected"
  echo "0 passed, 0 failed"
  exit 0
fi

printf '%s\n' $ids | xargs -P "$jobs" -I{} "$0" run-row {}

# report
killed=0
other=0
for id in $ids; do
  verdict=$(cat "$work/$id/verdict" 2>/dev/null || echo "not run")
  printf '%s\t%s\t%s\n' "$id" "$(awk -F'\t' -v id="$id" '$1 == id { print $2 ":" $3 "\t" $6 }' "$table")" "$verdict"
  if [ "$verdict" = killed ]; then
    killed=$((killed + 1))
  else
    other=$((other + 1))
  fi
done
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
