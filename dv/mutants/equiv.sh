#!/usr/bin/env bash
# Proves one mutant of the table equivalent to its unmutated module with eqy
set -euo pipefail

id=$1
out=$(realpath -m "${2:-build/mutants/eqy}")/$id
row=$(grep -P "^$id\t" "${TABLE:-dv/mutants/table}") || { echo "equiv: no row $id"; exit 1; }
IFS=$'\t' read -r _ file line _ _ _ old new <<<"$row"
module=$(basename "$file" .sv)

rm -rf "$out"
mkdir -p "$out/gate"
cp rtl/*.sv "$out/gate/"
sed "s#^rtl/#$PWD/rtl/#" rtl/nh_smt.f >"$out/gold.f"
sed "s#^rtl/#$out/gate/#" rtl/nh_smt.f >"$out/gate.f"
# Same placement rule as the mutant runner: the table's line, or else the one
# exact match of the old text in the file
python3 - "$out/gate/$(basename "$file")" "$line" "$old" "$new" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if number > len(lines) or lines[number - 1] != old:
    matches = [index + 1 for index, text in enumerate(lines) if text == old]
    if len(matches) != 1:
        sys.exit(f"equiv: old text found on {len(matches)} lines of {path}")
    print(f"equiv: line {number} moved to {matches[0]}")
    number = matches[0]
lines[number - 1] = new
open(path, "w").write("\n".join(lines))
EOF

# Both sides at the full-size default parameters
cat >"$out/$id.eqy" <<EOF
[gold]
read_slang -D SYNTHESIS -f $out/gold.f --top $module
prep -top $module

[gate]
read_slang -D SYNTHESIS -f $out/gate.f --top $module
prep -top $module

[strategy sat]
use sat
depth ${EQUIV_DEPTH:-5}
EOF

# An undecided proof is a failure, and so is one cut off by the time limit
cd "$out"
timeout "${EQUIV_LIMIT:-1800}" eqy -j "${EQUIV_JOBS:-2}" -f "$id.eqy" >eqy.log 2>&1 && status=0 || status=$?
tail -3 eqy.log
[ $status -eq 124 ] && echo "equiv: $id stopped after ${EQUIV_LIMIT:-1800} s, not proved"
[ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" eqy.log ||
  { echo "equiv: $id not proved equivalent"; exit 1; }
echo "equiv: $id proved equivalent"
