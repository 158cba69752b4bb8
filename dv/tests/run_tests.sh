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

# One name can run on several seeds, so logs and verdicts are keyed by both
run_one() {
  local name=$1 seed=$2 log="$logs/$1_$2.log"
  timeout 300 "$bin" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    $EXTRA_ARGS >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$log"; then
    echo "$name $seed PASS"
  else
    echo "$name $seed FAIL (exit $rc)"
  fi
}
export -f run_one
export bin logs

entries=$(grep -v '^\s*#' "$list" | awk 'NF>=2 {print $1, $2}')
dupes=$(sort <<<"$entries" | uniq -d)
[ -z "$dupes" ] || { echo "FAIL  repeated test list lines: $dupes"; exit 1; }

results=$(xargs -P "${JOBS:-2}" -L 1 bash -c 'run_one "$0" "$1"' <<<"$entries" | sort)

# A known-issues line names a test, and optionally one seed as name:seed
known_line() {
  grep -E "^$1:$2\b" "$known" || grep -E "^$1\s" "$known" || true
}

status=0
while read -r name seed verdict rest; do
  [ -z "$name" ] && continue
  listed=$(known_line "$name" "$seed")
  if [ "$verdict" = PASS ]; then
    [ -n "$listed" ] && echo "$name $seed: passes but is in the known-issues list"
    echo "PASS  $name $seed"
  elif [ -n "$listed" ]; then
    echo "KNOWN $name $seed ${rest} :: $(cut -d' ' -f2- <<<"$listed")"
  else
    echo "FAIL  $name $seed ${rest}"
    status=1
  fi
  grep -h "^MEASURE\|^KNOB" "$logs/${name}_${seed}.log" 2>/dev/null | sed "s/^/      /"
done <<<"$results"

# A listed test that is not in the test list cannot run
while read -r entry rest; do
  [ -z "$entry" ] || [[ "$entry" == \#* ]] && continue
  name=${entry%%:*}
  grep -qE "^$name\b" "$list" || { echo "FAIL  $entry (known issue, not in the test list)"; status=1; }
done <"$known"
exit $status
