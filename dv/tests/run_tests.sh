#!/usr/bin/env bash
# Runs the test list against one simulator binary; known issues are reported but do not fail
set -uo pipefail

bin=$1
list=$2
known=$3
logs=$4
shift 4
export EXTRA_ARGS="$*"

[ -x "$bin" ] || { echo "missing simulator binary $bin"; exit 1; }
[ -f "$list" ] || { echo "missing test list $list"; exit 1; }
[ -f "$known" ] || { echo "missing known-issues list $known"; exit 1; }
mkdir -p "$logs"

run_one() {
  local name=$1 seed=$2 log="$logs/$1.log"
  timeout 300 "$bin" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    $EXTRA_ARGS >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$log"; then
    echo "$name PASS"
  else
    echo "$name FAIL (exit $rc)"
  fi
}
export -f run_one
export bin logs

results=$(grep -v '^\s*#' "$list" | awk 'NF>=2 {print $1, $2}' |
  xargs -P "${JOBS:-2}" -L 1 bash -c 'run_one "$0" "$1"')

status=0
while read -r name verdict rest; do
  [ -z "$name" ] && continue
  listed=$(grep -E "^$name\b" "$known" || true)
  if [ "$verdict" = PASS ]; then
    [ -n "$listed" ] && echo "$name: passes but is in the known-issues list"
    echo "PASS  $name"
  elif [ -n "$listed" ]; then
    echo "KNOWN $name ${rest} :: ${listed#"$name"}"
  else
    echo "FAIL  $name ${rest}"
    status=1
  fi
  grep -h "^MEASURE" "$logs/$name.log" 2>/dev/null | sed "s/^/      /"
done <<<"$results"

# A listed test that is not in the test list cannot run
while read -r name rest; do
  [ -z "$name" ] || [[ "$name" == \#* ]] && continue
  grep -qE "^$name\b" "$list" || { echo "FAIL  $name (known issue, not in the test list)"; status=1; }
done <"$known"
exit $status
