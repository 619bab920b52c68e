#!/usr/bin/env bash
# proves a mutation-table row equivalent with eqy: prove.sh <id> <top module> <file list...>
# the row's file is the gold design, and the same file with the row applied is the gate
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1; top=$2; shift 2
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
file=$(echo "$row" | cut -f3); line=$(echo "$row" | cut -f4); new=$(echo "$row" | cut -f8)
work=${BUILD:-$root/build}/prove/$id
rm -rf "$work"; mkdir -p "$work"
cp "$root/$file" "$work/gold.sv"
python3 - "$work/gold.sv" "$line" "$new" "$work/gate.sv" <<'PY'
import sys
lines = open(sys.argv[1]).read().split("\n")
number = int(sys.argv[2])
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + sys.argv[3]
open(sys.argv[4], "w").write("\n".join(lines))
PY
sources=""
for f in "$@"; do sources="$sources $root/$f"; done
for side in gold gate; do
  cat >> "$work/$id.eqy" <<EQY
[$side]
read_slang -D SYNTHESIS -I $root/rtl/common $sources $work/$side.sv --top $top
prep -top $top
memory_map
flatten

EQY
done
# yosys sat first, because a partition per bit makes one sby run each too slow for a whole unit
cat >> "$work/$id.eqy" <<EQY
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
EQY
cd "$work" && eqy -j "${JOBS:-4}" -f "$id.eqy" > eqy.log 2>&1
grep -q "Successfully proved designs equivalent" eqy.log
