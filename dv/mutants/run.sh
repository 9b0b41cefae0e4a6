#!/usr/bin/env bash
# Run rows of dv/mutants/table.tsv, each against its own copy of rtl/
set -euo pipefail

# Usage: dv/mutants/run.sh all | ci | <id>..
# A row's test is build:test:seed[:program], unit:<bench>, eqy:<build> or
# sby:<build> for a row proved equivalent by prove.sh, or waived (reason in
# results.tsv).
# A row is killed when its test fails at run time ($error, an assertion or
# the watchdog) and the same test passes on the unmutated RTL. A build error,
# a time-out or a run that ends without a verdict is no kill and is reported
# as such.
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
work=$root/build/mutants
timeout_s=${MUTANT_TIMEOUT:-300}
log_limit_kb=${MUTANT_LOG_LIMIT_KB:-1048576}
jobs=${JOBS:-$(nproc)}
unset MAKEFLAGS MFLAGS MAKELEVEL

# fresh copy of the tree, with rtl/ its own and the rest linked
make_copy() {
  local dir=$1 entry
  rm -rf "$dir"
  mkdir -p "$dir/build"
  cp -r "$root/rtl" "$dir/rtl"
  for entry in "$root"/*; do
    case ${entry##*/} in
      rtl | build) ;;
      *) ln -s "$entry" "$dir/${entry##*/}" ;;
    esac
  done
  [ -d "$root/build/progs" ] && ln -s "$root/build/progs" "$dir/build/progs"
  return 0
}

# run one test (build:test:seed[:program] or unit:name) in a copy and print
# its first result word
run_test() {
  local dir=$1 test=$2 build name seed prog result
  IFS=: read -r build name seed prog <<<"$test"
  if [ "$build" = unit ]; then
    result=build/test/unit.$name.result
  else
    result=build/test/$build.$name.$seed${prog:+.$prog}.result
  fi
  # A bench that keeps running after a failed check can fill the disk, so the
  # log is capped and a run that reaches the cap is no kill.
  (
    ulimit -f "$log_limit_kb"
    make -C "$dir" --no-print-directory RUN_TIMEOUT="$timeout_s" ${seed:+SEED=$seed} "$result" >"$dir/make.log" 2>&1
  ) || true
  local log=${result%.result}.log
  if [ -f "$dir/$log" ] && [ "$(du -k "$dir/$log" | cut -f1)" -ge "$log_limit_kb" ]; then
    rm -f "$dir/$log"
    echo LOGLIMIT
  elif [ -f "$dir/$result" ]; then
    cat "$dir/$result"
  else
    echo MISSING
  fi
}

# the test on an unmutated copy, which must pass for its kills to count
run_base() {
  local test=$1
  local dir=$work/base/${test//:/.}
  make_copy "$dir"
  run_test "$dir" "$test" >"$dir/result"
}

# apply one row to a fresh copy and run its test
run_row() {
  local id=$1 file line old new test ci kind operator
  IFS=$'\t' read -r _ file line old new test ci kind operator < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local dir=$work/$id
  make_copy "$dir"

  # rows proved equivalent are proved again, and waived rows are not run
  case $test in
    eqy:* | sby:*)
      if "$root/dv/mutants/prove.sh" "$id" "${test#*:}" >"$dir/prove.log" 2>&1; then
        echo "equivalent" >"$dir/verdict"
      else
        echo "no kill (not proved equivalent)" >"$dir/verdict"
      fi
      return
      ;;
    waived)
      echo "waived" >"$dir/verdict"
      return
      ;;
  esac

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
  if cmp -s "$dir/$file" "$root/$file"; then
    echo "not run (no change)" >"$dir/verdict"
    return
  fi

  local verdict
  verdict=$(run_test "$dir" "$test")
  case ${verdict%% *} in
    FAIL)
      if [[ $verdict == *exit=0 ]]; then
        echo "no kill (ended without a verdict)"
      else
        echo "killed"
      fi
      ;;
    PASS) echo "survived" ;;
    BUILD) echo "no kill (build error)" ;;
    TIMEOUT) echo "no kill (time-out after ${timeout_s} s)" ;;
    LOGLIMIT) echo "no kill (log over ${log_limit_kb} KiB)" ;;
    *) echo "not run (${verdict%% *})" ;;
  esac >"$dir/verdict"
}

case ${1:-} in
  all) ids=$(awk -F'\t' '!/^#/ && NF >= 7 { print $1 }' "$table") ;;
  ci) ids=$(awk -F'\t' '!/^#/ && $7 == 1 { print $1 }' "$table") ;;
  run-row)
    run_row "$2"
    exit 0
    ;;
  run-base)
    run_base "$2"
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

# Each distinct test also runs once on the unmutated RTL, in the same pool.
tests=$(for id in $ids; do awk -F'\t' -v id="$id" '$1 == id && $6 !~ /^(eqy:|sby:|waived$)/ { print $6 }' "$table"; done | sort -u)
{
  for test in $tests; do echo "run-base $test"; done
  for id in $ids; do echo "run-row $id"; done
} | xargs -P "$jobs" -L 1 "$0"

# report, also kept in build/mutants/results.tsv
killed=0
equivalent=0
waived=0
other=0
results=$work/results.tsv
printf '# id\tfile:line\ttest\tkind\tverdict\n' >"$results"
for id in $ids; do
  test=$(awk -F'\t' -v id="$id" '$1 == id { print $6 }' "$table")
  verdict=$(cat "$work/$id/verdict" 2>/dev/null || echo "not run")
  base=$(cat "$work/base/${test//:/.}/result" 2>/dev/null || echo MISSING)
  if [ "$verdict" = killed ] && [ "${base%% *}" != PASS ]; then
    verdict="not counted (unmutated run: ${base%% *})"
  fi
  printf '%s\t%s\t%s\n' "$id" "$(awk -F'\t' -v id="$id" '$1 == id { print $2 ":" $3 "\t" $6 "\t" $8 }' "$table")" "$verdict" |
    tee -a "$results"
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "$killed killed, $equivalent equivalent, $waived waived, $other not killed"
[ "$other" -eq 0 ]
