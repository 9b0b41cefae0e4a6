#!/bin/bash
# Line and branch coverage of the RTL under Verilator
set -u
out=build/cov
jobs=${JOBS:-$(nproc)}
timeout_s=${RUN_TIMEOUT:-900}
mkdir -p $out
rm -rf $out/runs $out/merged.dat $out/merged.info $out/summary.txt

# The C++ is built without optimization, because the inlined test sequences
# make one very large function that takes gcc over ten minutes at -Os.
vflags="--binary --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps
  -Wno-fatal -Wno-lint -Wno-style -j $jobs dv/cov/coverage.vlt"
cflags="OPT=-O0 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

build() {
  local name=$1 top=$2
  shift 2
  rm -rf $out/$name
  mkdir -p $out/$name
  verilator $vflags -MAKEFLAGS "$cflags" "$@" --top-module $top -Mdir $out/$name -o sim \
    > $out/$name/build.log 2>&1
}

# builds
start=$(date +%s)
builds="full split fl iqsel"
for b in full split; do
  build $b tb -f rtl/rq_$b.f -f dv/tb.f dv/cov/cover_points.sv &
done
build fl tb_fl -f dv/unit/fl.f &
build iqsel tb_iqsel -f dv/unit/iqsel.f &
wait
status=0
for b in $builds; do
  if [ ! -x $out/$b/sim ]; then echo "BUILD $b failed (log $out/$b/build.log)"; status=1; fi
done
echo "builds took $(( $(date +%s) - start )) s"

# runs
start=$(date +%s)
mkdir -p $out/runs
awk '!/^[[:space:]]*(#|$)/' dv/cov/runs.list | while read -r b test seed; do
  if [ "$b" = unit ]; then
    echo "$test $test $seed unit.$test.$seed tb_$test"
  else
    echo "$b $test $seed $b.$test.$seed $test"
  fi
done > $out/runs/list

run_one() {
  local b=$1 test=$2 seed=$3 name=$4 pass=$5 dir=$out/runs/$4 verdict
  mkdir -p $dir
  timeout $timeout_s $out/$b/sim +TEST=$test +verilator+seed+$seed \
    +verilator+coverage+file+$dir/coverage.dat > $dir/log 2>&1
  rc=$?
  if [ ! -x $out/$b/sim ]; then verdict=BUILD
  elif [ $rc -eq 124 ]; then verdict=TIMEOUT
  elif [ $rc -eq 0 ] && grep -qw "TEST $pass PASS" $dir/log; then verdict=PASS
  else verdict=FAIL; fi
  echo "$verdict $name exit=$rc" | tee $dir/result
}
export -f run_one
export out timeout_s
xargs -P $jobs -L 1 bash -c 'run_one "$@"' _ < $out/runs/list
echo "runs took $(( $(date +%s) - start )) s"
passed=$(cat $out/runs/*/result | grep -c '^PASS ')
failed=$(cat $out/runs/*/result | grep -vc '^PASS ')
grep -hv '^PASS ' $out/runs/*/result | sed 's/^/failed: /'
[ $failed -eq 0 ] || status=1

# merge and summary
dats=$(ls $out/runs/*/coverage.dat 2>/dev/null)
if [ -z "$dats" ]; then echo "no coverage data"; exit 1; fi
verilator_coverage --write $out/merged.dat $dats > /dev/null
verilator_coverage --write-info $out/merged.info $out/merged.dat > /dev/null
rm -rf $out/annotate
verilator_coverage --annotate $out/annotate --annotate-min 1 $out/merged.dat > /dev/null
python3 dv/cov/summary.py $out/merged.dat $out/runs dv/cov/exclusions > $out/summary.txt || status=1
cat $out/summary.txt
echo "$passed passed, $failed failed"
exit $status
