#!/usr/bin/env bash
# Run one formal property: its SymbiYosys proof and the SVA simulation of its harness
set -u
prop=$1
out=$(realpath -m "$2/$prop")
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")

case $prop in
  reg_state) harness=nh_fv_regs ;;
  commit_order) harness=nh_fv_rob ;;
  store_conservation | sb_order) harness=nh_fv_sb ;;
  reconfig_bound) harness=nh_fv_reconfig ;;
  *) echo "formal: unknown property $prop" >&2; exit 1 ;;
esac

mkdir -p "$out"
result="$out/result.txt"
start=$(date +%s)

# Proof. Anything but PASS from sby is a failure, including a timeout.
sby_status=ERROR
(cd "$here" && timeout 900 sby -f -d "$out/sby" "$prop.sby") >"$out/sby.log" 2>&1
if [ -f "$out/sby/status" ]; then
  sby_status=$(awk '{print $1; exit}' "$out/sby/status")
fi

# Simulation of the same property as concurrent SVA in Verilator
sim_status=FAIL
if (cd "$root" && verilator --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
    -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --top-module "${harness}_tb" -Mdir "$out/obj" \
    -f rtl/nh_smt.f "formal/$harness.sv" "formal/sim/${harness}_tb.sv" -o sim) >"$out/sim_build.log" 2>&1; then
  if "$out/obj/sim" +verilator+seed+1 >"$out/sim.log" 2>&1 && grep -q '^PASS$' "$out/sim.log"; then
    sim_status=PASS
  fi
fi

seconds=$(($(date +%s) - start))
known=$(awk -v p="$prop" '$1 == p {$1 = ""; sub(/^ /, ""); print; exit}' "$here/known_failures.txt")

if [ "$sby_status" = PASS ] && [ "$sim_status" = PASS ]; then
  verdict=PASS
  [ -n "$known" ] && verdict="PASS (listed as a known failure, remove it)"
  code=0
elif [ -n "$known" ]; then
  verdict="KNOWN FAILURE: $known"
  code=0
else
  verdict=FAIL
  code=1
fi
printf '%-20s proof %-8s sva-sim %-5s %5ss  %s\n' "$prop" "$sby_status" "$sim_status" "$seconds" "$verdict" | tee "$result"
exit $code
