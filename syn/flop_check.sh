#!/bin/bash
# flops of one module after the flow's synthesis steps up to dfflibmap, without abc
# usage: syn/flop_check.sh <top> <out> [nokeep]
set -euo pipefail

top=$1
out=$2
mode=${3:-}
root=${HWK_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
mkdir -p "$out"

# the nokeep run reads a copy of the sources with every keep attribute removed
if [ "$mode" = nokeep ]; then
  rm -rf "$out/root"
  mkdir -p "$out/root"
  cp -r "$root/rtl" "$root/syn" "$out/root/"
  find "$out/root/rtl" -name '*.sv' -exec sed -i 's/(\* keep \*) *//' {} +
  root=$out/root
fi

files=$(HWK_ROOT=$root "$root/syn/flist.sh" "$root/rtl/hwk_top.f" | tr '\n' ' ')
lib=$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
blackboxes=""
for macro in fakeram7_64x256 fakeram7_256x32 fakeram_256x64 fakeram7_256x256 fakeram7_2048x39; do
  blackboxes="$blackboxes --blackboxed-module $macro"
done

cat > "$out/flops.ys" <<EOS
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $top -I$root/rtl/common $blackboxes $files $root/syn/fakeram_blackbox.sv
setattr -unset init
hierarchy -check -top $top
synth -flatten -noabc -run :fine
synth -top $top -noabc -run fine:
chformal -remove
opt -purge
dfflibmap -liberty $lib
opt
tee -o $out/stat.txt stat
write_verilog -noattr $out/flops.v
EOS

yosys -m slang -q -l "$out/yosys.log" -s "$out/flops.ys"
count=$(grep -cE '^ *DFF[A-Za-z0-9_]+ ' "$out/flops.v" || true)
if [ "$count" -eq 0 ]; then
  echo "flop_check: no flops found in $out/flops.v" >&2
  exit 1
fi
echo "$top ${mode:-keep} flops $count"
