#!/usr/bin/env bash
# proves a mutation-table row equivalent inside the modules that drive it: prove_context.sh <id>
# dv/mutants/context/<id>.sv holds the original and the mutated module side by side with the
# context shared, and <id>.sby runs the proof; the mutated copy is renamed <module>_gate
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "no row $id"; exit 1; }
file=$(echo "$row" | cut -f3); line=$(echo "$row" | cut -f4); new=$(echo "$row" | cut -f8)
module=$(basename "$file" .sv)
work=${BUILD:-$root/build}/prove/$id
rm -rf "$work"; mkdir -p "$work"
cp -r "$root/rtl" "$work/rtl"
cp "$root/dv/formal/hwk_ram_sp_free.sv" "$work/hwk_ram_sp.sv"
cp "$root/dv/mutants/context/$id.sv" "$root/dv/mutants/context/$id.sby" "$work/"
cp "$root/$file" "$work/gold.sv"
python3 - "$work/gold.sv" "$line" "$new" "$work/gate.sv" "$module" <<'PY'
import re
import sys
lines = open(sys.argv[1]).read().split("\n")
number = int(sys.argv[2])
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + sys.argv[3]
text = re.sub(r"\bmodule " + sys.argv[5] + r"\b", "module " + sys.argv[5] + "_gate", "\n".join(lines))
open(sys.argv[4], "w").write(text)
PY
cd "$work" && sby -f -d sby "$id.sby" > sby.log 2>&1 || true
grep -q "DONE (PASS" sby.log
