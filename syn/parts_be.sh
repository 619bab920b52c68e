#!/bin/sh
# cells of each back-end submodule, hierarchy kept, mapped to the ASAP7 slow-corner libraries
# run from the repository root: syn/parts_be.sh [out_dir]
set -e
root=$(pwd)
out=${1:-build/parts_be}
mkdir -p "$out" "$out/lib"
lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
libs=""
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120; do
  [ -f "$out/lib/$name.lib" ] || zcat "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$out/lib/$name.lib"
  libs="$libs -liberty $out/lib/$name.lib"
done
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
libs="$libs -liberty $seq_lib"
HWK_ROOT=$root yosys -q -l "$out/be.log" -p "
  read_slang -D SYNTHESIS -f rtl/common/common.f -f rtl/code/code.f -f rtl/disc/disc.f \
    -f rtl/loop/loop.f -f rtl/lock/lock.f -f rtl/be/be.f syn/fakeram_blackbox.sv \
    --top hwk_be_top --keep-hierarchy
  hierarchy -check -top hwk_be_top
  synth -top hwk_be_top
  dfflibmap -liberty $seq_lib
  abc -D 1876 $libs -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
  opt_clean
  tee -o $out/be.stat stat"
awk '/^=== / {name = $2} /^ +[0-9]+ cells$/ && name != "" {print name, $1; name = ""}' \
  "$out/be.stat" > "$out/cells.txt"
[ -s "$out/cells.txt" ] || { echo "no cell counts in $out/be.stat"; exit 1; }
cat "$out/cells.txt"
