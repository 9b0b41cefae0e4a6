#!/bin/bash
# Line and branch coverage of the RTL under Verilator, with the test plan's cover points
set -u
block=${1:-iq}
jobs=${JOBS:-$(nproc)}
timeout_s=${RUN_TIMEOUT:-900}
prog_dir=${PROG_DIR:-build/progs}
rand_reset=2
known_lists=

# Every build splits its C++ into many small files and functions, because
# gcc's time grows much faster than the size of one function. The hot code is
# built at -O1 and the run-once setup code, which holds the coverage tables,
# at -O0. All builds are compiled by one make, so they share the job slots.
vflags="--cc --exe --main --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
  --output-split 20000 --output-split-cfuncs 2000"
cflags="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Per block: output folder, control file, exclusions, run list (build, test,
# seed and an optional program) and builds (name, top, sources). The
# load-store unit runs its own whole regression list, with the runs of a
# 4-entry fence queue in a build of their own.
case $block in
  iq)
    out=build/cov
    vflags="$vflags dv/cov/coverage.vlt"
    exclusions=dv/cov/exclusions
    run_list=dv/cov/runs.list
    builds=(
      "full tb -f rtl/rq_full.f -f dv/tb.f dv/cov/cover_points.sv"
      "split tb -f rtl/rq_split.f -f dv/tb.f dv/cov/cover_points.sv"
      "fl tb_fl -f dv/unit/fl.f"
      "iqsel tb_iqsel -f dv/unit/iqsel.f"
    )
    ;;
  lsu)
    out=build/cov-lsu
    vflags="$vflags dv/cov/lsu_coverage.vlt --pipe-filter dv/cov/no_inline.py"
    exclusions=dv/cov/lsu_exclusions
    run_list=dv/lsu/regress.list
    builds=(
      "lsu tb_lsu -f rtl/lsu/rq_lsu.f -f dv/lsu/checkers.f -f dv/lsu/tb.f"
      "lsu4 tb_lsu -GFENCES=4 -f rtl/lsu/rq_lsu.f -f dv/lsu/checkers.f -f dv/lsu/tb.f"
    )
    ;;
  fe)
    out=build/cov-fe
    vflags="$vflags dv/cov/fe_coverage.vlt"
    exclusions=dv/cov/fe_exclusions
    run_list=dv/fe/regress.list
    # The front end's bus-functional models drive their outputs from bit
    # variables with no initializer, which Verilator's random start would
    # make nonzero before the first reset. We start every variable at zero,
    # as a two-state bit starts in the simulator.
    rand_reset=0
    known_lists="dv/fe/known.list dv/cov/fe_known.list"
    builds=(
      "fe tb_fe -f dv/ram/models.f -f rtl/fe/rq_fe.f -f dv/fe/tb.f -f dv/fe/checkers.f"
    )
    ;;
  *)
    echo "unknown block $block"
    exit 1
    ;;
esac
rm -rf $out/runs $out/merged.dat $out/summary.txt $out/misses.txt
mkdir -p $out/runs
verilator --version

# program traces, built as make test builds them
progs=$(awk '!/^[[:space:]]*(#|$)/ && NF > 3 { print $4 }' $run_list | sort -u)
if [ -n "$progs" ]; then
  make --no-print-directory progs PROGS="$(echo $progs)" PROG_OUT=$prog_dir || echo "program build failed"
fi

verilate() {
  local name=$1 top=$2
  shift 2
  rm -rf $out/$name
  mkdir -p $out/$name
  verilator $vflags "$@" --top-module $top -Mdir $out/$name -o sim > $out/$name/build.log 2>&1
}

start=$SECONDS
for line in "${builds[@]}"; do
  verilate $line &
done
wait
echo "verilation took $(( SECONDS - start )) s"

start=$SECONDS
{
  echo "all:"
  for line in "${builds[@]}"; do
    set -- $line
    echo "all: $1"
    echo "$1:"
    echo "	+@\$(MAKE) -C $out/$1 -f V$2.mk $cflags >> $out/$1/build.log 2>&1 || echo 'BUILD $1 failed (log $out/$1/build.log)'"
  done
} > $out/builds.mk
make -s -j $jobs -f $out/builds.mk
echo "compilation took $(( SECONDS - start )) s"
status=0
for line in "${builds[@]}"; do
  set -- $line
  [ -x $out/$1/sim ] || status=1
done

# runs: build, test (a unit testbench's name for its own builds), seed and
# program
awk '!/^[[:space:]]*(#|$)/ { run = $1 " " $2 " " $3; if (NF > 3) run = run " " $4; print run }' \
  $run_list > $out/runs/list

run_one() {
  local build=$1 test=$2 seed=$3 prog=${4:-} name dir rc verdict
  local args=()
  name=$build.$test.$seed${prog:+.$prog}
  dir=$out/runs/$name
  mkdir -p $dir
  if [ ! -x $out/$build/sim ]; then
    echo "BUILD $name" | tee $dir/result
    return
  fi
  if [ -n "$prog" ]; then
    if [ ! -f $prog_dir/$prog.trace ]; then
      echo "missing program trace $prog_dir/$prog.trace" > $dir/log
      echo "NOTRACE $name" | tee $dir/result
      return
    fi
    args=(+PROG=$prog +TRACE=$prog_dir/$prog.trace)
  fi
  timeout $timeout_s $out/$build/sim +TEST=$test "${args[@]}" +verilator+seed+$seed +verilator+rand+reset+$rand_reset \
    +verilator+coverage+file+$dir/coverage.dat > $dir/log 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then verdict=TIMEOUT
  elif [ $rc -ne 0 ] || ! grep -qw "TEST $test PASS" $dir/log; then verdict=FAIL
  elif [ ! -s $dir/coverage.dat ]; then verdict=NODATA
  else verdict=PASS; fi
  echo "$verdict $name exit=$rc" | tee $dir/result
}
export -f run_one
export out timeout_s prog_dir rand_reset

start=$SECONDS
xargs -P $jobs -L 1 bash -c 'run_one "$@"' _ < $out/runs/list
echo "runs took $(( SECONDS - start )) s"

# Runs known to fail, one run name a line followed by # and the reason. A
# listed run that fails is reported with its reason and not counted, and a
# listed run that passes counts as passed.
list_status=0
for list in $known_lists; do
  if [ ! -f $list ]; then
    echo "missing known-issue list $list"
    list_status=1
  elif unparsed=$(awk '!/^[[:space:]]*(#|$)/ && !/^[^[:space:]#]+[[:space:]]+#[[:space:]]*[^[:space:]]/' $list) &&
       [ -n "$unparsed" ]; then
    echo "unparsed line in $list: $unparsed"
    list_status=1
  fi
done

known_reason() {
  local list
  for list in $known_lists; do
    [ -f $list ] || continue
    awk -v run="$1" '$1 == run && $2 ~ /^#/ { sub(/^[^#]*#[[:space:]]*/, ""); print; found = 1; exit }
      END { exit !found }' $list && return 0
  done
  return 1
}

# coverage of the passed runs only
passed=0
failed=0
known=0
while read -r build test seed prog; do
  name=$build.$test.$seed${prog:+.$prog}
  if grep -qs '^PASS ' $out/runs/$name/result; then
    passed=$((passed + 1))
  else
    if grep -qs '^FAIL ' $out/runs/$name/result && known_reason $name > /dev/null; then known=$((known + 1))
    else failed=$((failed + 1)); fi
    rm -f $out/runs/$name/coverage.dat
  fi
done < $out/runs/list
dats=$(ls $out/runs/*/coverage.dat 2>/dev/null)
if [ -n "$dats" ]; then
  verilator_coverage --write $out/merged.dat $dats > /dev/null
  rm -rf $out/annotate
  verilator_coverage --annotate $out/annotate --annotate-min 1 $out/merged.dat > /dev/null
fi
python3 dv/cov/summary.py $out/runs $exclusions --block $block --misses $out/misses.txt > $out/summary.txt || status=1
cat $out/summary.txt
while read -r build test seed prog; do
  name=$build.$test.$seed${prog:+.$prog}
  if grep -qs '^PASS ' $out/runs/$name/result; then
    known_reason $name > /dev/null && echo "known issue now passes: $name"
    continue
  fi
  result=$(cat $out/runs/$name/result 2>/dev/null || echo "$name no result")
  if grep -qs '^FAIL ' $out/runs/$name/result && reason=$(known_reason $name); then echo "known: $result ($reason)"
  else echo "failed: $result"; fi
done < $out/runs/list
[ $failed -eq 0 ] && [ $list_status -eq 0 ] || status=1
[ $known -eq 0 ] || echo "$known known to fail, not counted"
echo "$passed passed, $failed failed"
echo "coverage step took $SECONDS s"
exit $status
