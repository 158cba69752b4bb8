#!/usr/bin/env bash
# Run one formal property: its SymbiYosys proof and the SVA simulation of its harness
set -u
prop=$1
out=$(realpath -m "$2/$prop")
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")

# A proof that runs past this is a failure, not a pass at a smaller depth
limit=${FORMAL_TIMEOUT:-1200}

case $prop in
  reg_state | reg_state_deep) harness=nh_fv_regs ;;
  commit_order) harness=nh_fv_rob ;;
  store_conservation | sb_order) harness=nh_fv_sb ;;
  reconfig_bound | reconfig_stop) harness=nh_fv_reconfig ;;
  *) echo "formal: unknown property $prop" >&2; exit 1 ;;
esac

rm -rf "$out"
mkdir -p "$out"
result="$out/result.txt"
start=$(date +%s)

# What the proof claims when it passes: prove mode is unbounded, bmc mode
# holds to the stated depth
mode=$(awk '$1 == "mode" {print $2; exit}' "$here/$prop.sby")
depth=$(awk '$1 == "depth" {print $2; exit}' "$here/$prop.sby")
case $mode in
  prove) claim="proved unbounded" ;;
  bmc) claim="bounded to depth ${depth:?bmc needs a depth}" ;;
  *) echo "formal: $prop.sby has no usable mode" >&2; exit 1 ;;
esac

# The SVA simulation builds while the proof runs
(
  cd "$root" || exit 1
  verilator --binary --build-jobs 1 --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
    -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --top-module "${harness}_tb" -Mdir "$out/obj" \
    -f rtl/nh_smt.f "formal/$harness.sv" "formal/sim/${harness}_tb.sv" -o sim >"$out/sim_build.log" 2>&1
) &
build_pid=$!

# Proof. Anything but PASS from sby is a failure, including a timeout. A
# file with tasks passes only when every task passes.
sby_status=ERROR
if grep -q '^\[tasks\]' "$here/$prop.sby"; then
  (cd "$here" && timeout "$limit" sby -f --prefix "$out/sby" "$prop.sby") >"$out/sby.log" 2>&1
else
  (cd "$here" && timeout "$limit" sby -f -d "$out/sby_all" "$prop.sby") >"$out/sby.log" 2>&1
fi
sby_rc=$?
statuses=$(cat "$out"/sby_*/status 2>/dev/null | awk '{print $1}' | sort -u)
if [ -n "$statuses" ]; then
  sby_status=PASS
  for status in $statuses; do
    [ "$status" = PASS ] || sby_status=$status
  done
fi
tasks=$(awk '/^\[tasks\]/ {inside = 1; next} /^\[/ {inside = 0} inside && NF' "$here/$prop.sby" | wc -l)
[ "$tasks" -eq 0 ] && tasks=1
[ "$(ls "$out"/sby_*/status 2>/dev/null | wc -l)" -eq "$tasks" ] || sby_status=ERROR
[ "$sby_rc" -eq 124 ] && sby_status=TIMEOUT
[ "$sby_rc" -ne 0 ] && [ "$sby_status" = PASS ] && sby_status=ERROR

# Simulation of the same property as concurrent SVA in Verilator. A failed
# assertion stops the run with a nonzero exit, and the bench prints PASS last.
sim_status=FAIL
if wait "$build_pid"; then
  if "$out/obj/sim" +verilator+seed+1 >"$out/sim.log" 2>&1 && grep -q '^PASS$' "$out/sim.log"; then
    sim_status=PASS
  fi
fi

seconds=$(($(date +%s) - start))
# times must run in this shell, not in a command substitution, to see the children
times >"$out/times.txt"
cpu=$(awk 'NR == 2 {split($1, u, "m"); split($2, s, "m"); printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2]}' "$out/times.txt")
known=$(awk -v p="$prop" '$1 == p {$1 = ""; sub(/^ /, ""); print; exit}' "$here/known_failures.txt")

if [ "$sby_status" = PASS ] && [ "$sim_status" = PASS ]; then
  verdict="$claim"
  [ -n "$known" ] && verdict="$claim (listed as a known failure, remove it)"
  code=0
elif [ -n "$known" ]; then
  verdict="KNOWN FAILURE: $known"
  code=0
else
  verdict=FAIL
  code=1
fi
printf '%-20s proof %-8s sva-sim %-5s %5ss wall %5ss cpu  %s\n' "$prop" "$sby_status" "$sim_status" \
  "$seconds" "$cpu" "$verdict" | tee "$result"
exit $code
