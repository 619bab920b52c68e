#!/usr/bin/env bash
# Runs the back-end lines of dv/tests/ci/be.list on two commits with every output port of
# hwk_be_top traced per cycle, and compares the traces.
# usage: dv/unit/be/port_trace.sh <commit> <commit>   (from the repository root; BUILD, JOBS)
set -u
[ $# -eq 2 ] || { echo "usage: $0 <commit> <commit>"; exit 1; }
root=$(pwd)
build=$(realpath -m "${BUILD:-build}")/port_trace
jobs=${JOBS:-2}
benches="be_smoke be_model be_model_cross be_lock"
flags=$(make -s --no-print-directory verilator-flags | sed 's/--coverage[^ ]*//g; s/dv\/cov\/bench.vlt//')
[ -n "$flags" ] || { echo "no verilator flags from the makefile"; exit 1; }
lines=$(grep -E "^(be_smoke|be_model|be_model_cross|be_lock) " dv/tests/ci/be.list)
[ -n "$lines" ] || { echo "no back-end lines in dv/tests/ci/be.list"; exit 1; }

for commit in "$1" "$2"; do
  src=$build/$commit
  rm -rf "$src"; mkdir -p "$src/runs"
  git archive "$commit" rtl dv | tar -x -C "$src" || { echo "cannot read $commit"; exit 1; }
  cp "$root/dv/unit/be/hwk_be_port_trace.sv" "$src/port_trace.sv"
  for bench in $benches; do
    (cd "$src" && HWK_ROOT=. verilator $flags -Mdir "$src/obj_$bench" -f "dv/tests/$bench.f" \
      port_trace.sv --top-module "tb_$bench" -o "$src/sim_$bench" > "$src/build_$bench.log" 2>&1) \
      || { echo "build failed: $commit $bench ($src/build_$bench.log)"; exit 1; }
  done
  echo "$lines" | SRC=$src xargs -P "$jobs" -L 1 bash -c \
    'b=$0; n=$1; shift; "$SRC/sim_$b" +verilator+rand+reset+2 "$@" \
       +port_trace="$SRC/runs/$b.$n.trace" > "$SRC/runs/$b.$n.log" 2>&1
     grep -q "^TEST PASSED" "$SRC/runs/$b.$n.log" || echo "run failed: $SRC/runs/$b.$n.log"' \
    | tee "$src/failures.txt"
  [ -s "$src/failures.txt" ] && exit 1
done

same=0; differ=0
while read -r bench name _; do
  a=$build/$1/runs/$bench.$name.trace
  b=$build/$2/runs/$bench.$name.trace
  if [ -s "$a" ] && cmp -s "$a" "$b"; then
    same=$((same + 1))
  else
    differ=$((differ + 1)); echo "differs: $bench/$name"
  fi
done <<< "$lines"
echo "$same traces the same, $differ differ"
[ "$differ" -eq 0 ]
