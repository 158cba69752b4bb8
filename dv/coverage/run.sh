#!/usr/bin/env bash
# Unit testbench runs of make unit on the coverage builds, one data file per run
set -uo pipefail

dir=$1
seeds=${SEEDS:-"1 2 3"}
sched_tests=${SCHED_TESTS:?the scheduler tests of make unit}
data=$dir/data
runs=$dir/runs
mkdir -p "$data" "$runs"

# The LSQ configurations are those of its own makefile, so the two cannot drift
lsq_configs() {
  make -s -C dv/unit/lsq --no-print-directory --eval "cov-configs: ; @echo \$($1)" cov-configs
}
full_configs=$(lsq_configs CONFIGS) || exit 1
proof_configs=$(lsq_configs PROOF_CONFIGS) || exit 1
[ -n "$full_configs" ] && [ -n "$proof_configs" ] || { echo "FAIL no LSQ configurations"; exit 1; }

# name, pass pattern, binary and arguments; one run per line
{
  for seed in $seeds; do
    for size in 0 1; do
      echo "rename$size.$seed ^PASS\$ $dir/unit/rename$size/tb +SEED=$seed"
    done
    for size in full proof; do
      echo "rob_$size.$seed ^PASS $dir/unit/rob_$size/tb +SEED=$seed"
    done
    for test in $sched_tests; do
      echo "sched_$test.$seed ^PASS $dir/unit/sched/tb +TEST=$test +SEED=$seed"
    done
    for size in full proof; do
      configs=$full_configs
      [ $size = proof ] && configs=$proof_configs
      for config in $configs; do
        IFS=: read -r threads dwords inval mode <<<"$config"
        echo "lsq_$size.t$threads.w$dwords.i$inval.$mode.$seed ^PASS.nh_lsq_tb" \
          "$dir/unit/lsq_$size/tb +SEED=$seed +THREADS=$threads +DWORDS=$dwords +INVAL=$inval" \
          "+MODE=$mode +verilator+seed+$seed +verilator+rand+reset+2"
      done
    done
    for size in full proof; do
      echo "sb_$size.$seed ^PASS $dir/unit/sb_$size/tb +seed=$seed"
    done
    echo "mdp.$seed ^PASS $dir/unit/mdp/tb +SEED=$seed"
    echo "refcount.$seed ^PASS $dir/unit/refcount/tb +SEED=$seed"
  done
  echo "reconfig ^PASS $dir/unit/reconfig/tb"
} >"$dir/runs.txt"

run_one() {
  local name=$1 pattern=$2
  shift 2
  mkdir -p "$runs/$name"
  (cd "$runs/$name" && timeout 900 "$@" +verilator+coverage+file+"$data/unit.$name.dat" >log 2>&1)
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "$pattern" "$runs/$name/log" && [ -s "$data/unit.$name.dat" ]; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc, see $runs/$name/log)"
  fi
}
export -f run_one
export runs data

results=$(xargs -P "${JOBS:-2}" -L 1 bash -c 'run_one "$@"' _ <"$dir/runs.txt" | sort)
grep '^FAIL' <<<"$results"
passed=$(grep -c '^PASS' <<<"$results")
total=$(wc -l <"$dir/runs.txt")
echo "$passed of $total unit runs passed"
[ "$passed" -eq "$total" ]
