#!/usr/bin/env bash
# Runs the test list and the unit testbenches on the coverage builds, one folder per run
set -uo pipefail

dir=$1
shift
top_args="$*"
seeds=${SEEDS:-"1 2 3"}
list=dv/tests/test_list.txt
known=dv/tests/known_issues.txt
runs=$dir/runs
mkdir -p "$runs"

# name, pass pattern, binary and arguments; one run per line
{
  grep -v '^\s*#' "$list" | awk 'NF>=2 {print $1, $2}' | while read -r name seed; do
    echo "top.$name ^PASS.$name\$ $dir/top/Vnh_tb_top +TEST=$name +SEED=$seed" \
      "+verilator+seed+$seed +verilator+rand+reset+2 $top_args +WORKDIR=$runs/top.$name"
  done
  for seed in $seeds; do
    for size in 0 1; do
      echo "rename$size.$seed ^PASS\$ $dir/unit/rename$size/tb +SEED=$seed"
    done
    for size in full proof; do
      echo "rob_$size.$seed ^PASS $dir/unit/rob_$size/tb +SEED=$seed"
    done
    for test in chain stream random muldiv flush; do
      echo "sched_$test.$seed ^PASS $dir/unit/sched/tb +TEST=$test +SEED=$seed"
    done
    for config in full:1:32:20 full:2:32:20 full:4:32:20 full:1:4:20 full:4:4:20 full:1:16:250 \
      proof:1:8:20 proof:2:4:20; do
      IFS=: read -r size threads dwords inval <<<"$config"
      echo "lsq_$size.t$threads.w$dwords.i$inval.$seed ^PASS.nh_lsq_tb $dir/unit/lsq_$size/tb" \
        "+SEED=$seed +THREADS=$threads +DWORDS=$dwords +INVAL=$inval +verilator+seed+$seed" \
        "+verilator+rand+reset+2"
    done
    for size in full proof; do
      echo "sb_$size.$seed ^PASS $dir/unit/sb_$size/tb +seed=$seed"
    done
  done
  echo "reconfig ^PASS $dir/unit/reconfig/tb"
} >"$dir/runs.txt"

run_one() {
  local name=$1 pattern=$2
  shift 2
  mkdir -p "$runs/$name"
  (cd "$runs/$name" && timeout 900 "$@" +verilator+coverage+file+coverage.dat >log 2>&1)
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "$pattern" "$runs/$name/log" && [ -s "$runs/$name/coverage.dat" ]; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc)"
  fi
}
export -f run_one
export runs

results=$(xargs -P "${JOBS:-2}" -L 1 bash -c 'run_one "$@"' _ <"$dir/runs.txt")

# A failing run still counts, but only a known issue may fail, and it must
# have written its coverage data
status=0
while read -r verdict name rest; do
  [ -z "$name" ] && continue
  if [ "$verdict" = FAIL ]; then
    test=${name#top.}
    if [ "$test" != "$name" ] && grep -qE "^$test\b" "$known" && [ -s "$runs/$name/coverage.dat" ]; then
      echo "KNOWN $name $rest"
    else
      echo "FAIL  $name $rest (see $runs/$name/log)"
      status=1
    fi
  fi
done <<<"$results"
echo "$(grep -c '^PASS' <<<"$results") of $(wc -l <"$dir/runs.txt") coverage runs passed"
exit $status
