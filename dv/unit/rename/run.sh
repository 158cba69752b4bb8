#!/bin/bash
# Build and run the rename unit testbench at full and proof size on fixed seeds
set -euo pipefail
cd "$(dirname "$0")/../../.."
out=${1:-build/unit/rename}
seeds=${SEEDS:-"1 2 3"}
srcs="rtl/nh_pkg.sv rtl/nh_rename_map.sv rtl/nh_rename_group.sv rtl/nh_rename.sv rtl/nh_refcount.sv
  rtl/nh_freelist_walk.sv rtl/nh_freelist_class.sv rtl/nh_freelist.sv dv/unit/rename/tb_rename.sv"
status=0
for size in 0 1; do
  dir=$out/size$size
  mkdir -p "$dir"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 \
    --top-module tb_rename -GProofSize=$size -Mdir "$dir/obj" $srcs -o tb >"$dir/build.log" 2>&1
  for seed in $seeds; do
    log=$dir/seed$seed.log
    if "$dir/obj/tb" +SEED="$seed" >"$log" 2>&1 && grep -q "^PASS$" "$log"; then
      echo "PASS size$size seed $seed"
    else
      echo "FAIL size$size seed $seed (see $log)"
      status=1
    fi
  done
done
exit $status
