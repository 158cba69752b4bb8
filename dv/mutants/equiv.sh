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
python3 - "$out/gate/$(basename "$file")" "$line" "$old" "$new" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1] != old:
    sys.exit(f"equiv: line {number} of {path} is not the old text")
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
depth 5
EOF

cd "$out"
eqy -f "$id.eqy" >eqy.log 2>&1 && status=0 || status=$?
tail -3 eqy.log
exit $status
