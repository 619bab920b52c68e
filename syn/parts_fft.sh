#!/bin/sh
# cells of each fft layout part, flat, mapped to the ASAP7 slow-corner libraries
# run from the repository root: syn/parts_fft.sh [out_dir]
set -e
root=$(pwd)
out=${1:-build/parts_fft}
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
for part in input pair0 pair1 pair2 pair3 output; do
  top=hwk_fft_$part
  HWK_ROOT=$root yosys -q -l "$out/$part.log" -p "
    read_slang -D SYNTHESIS -f rtl/common/common.f -f rtl/fft/fft.f syn/fakeram_blackbox.sv --top $top
    hierarchy -check -top $top
    synth -top $top -flatten
    dfflibmap -liberty $seq_lib
    abc -D 1876 $libs -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
    opt_clean
    tee -o $out/$part.stat stat"
  cells=$(awk '/^ +[0-9]+ cells$/ {print $1; exit}' "$out/$part.stat")
  [ -n "$cells" ] || { echo "no cell count for $top"; exit 1; }
  echo "$top $cells"
done
