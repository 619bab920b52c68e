#!/usr/bin/env bash
# applies each enabled row of dv/mutants/mutants.tsv to a copy of rtl/ and runs its test
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}/mutants
table=${MUTANTS_TABLE:-$root/dv/mutants/mutants.tsv}
units_file=$root/dv/mutants/units.txt
waived_file=$root/dv/mutants/waived.txt
equivalent_file=$root/dv/mutants/equivalent.txt
jobs=${JOBS:-4}
# the bench flags come from the makefile, so the compiler cache serves the mutants too
flags=$(make -s --no-print-directory -C "$root" verilator-flags)
[ -n "$flags" ] || { echo "no verilator flags from the makefile"; exit 1; }
mkdir -p "$build"

# a mutant shares the compiler cache of the unmutated benches, so only its changed files compile
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-$root/build}")/ccache}
fi

[ -f "$table" ] || { echo "missing $table"; exit 1; }
[ -f "$units_file" ] || { echo "missing $units_file"; exit 1; }

one() {
  IFS=$'\t' read -r id unit file line class operator old new test <<< "$1"
  work=$build/$id
  rm -rf "$work"; mkdir -p "$work"
  cp -r "$root/rtl" "$work/rtl"
  ln -s "$root/dv" "$work/dv"
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "GONE $id: $file:$line no longer reads as the table says"; return
  fi
  python3 - "$work/$file" "$line" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  bench=${test%% *}
  args=${test#"$bench"}
  if ! (cd "$work" && HWK_ROOT=. verilator $flags -Mdir "$work/obj" -f "dv/tests/$bench.f" \
      --top-module "tb_$bench" -o "$work/sim" > "$work/build.log" 2>&1); then
    echo "BROKEN $id: does not build ($work/build.log)"; return
  fi
  (cd "$work" && HWK_ROOT=$work timeout 600 "$work/sim" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$work/coverage.dat" $args > "$work/run.log" 2>&1)
  rc=$?
  if [ $rc -ne 0 ] || grep -qE "^TEST FAILED|%Error|Assertion failed" "$work/run.log" \
      || ! grep -q "^TEST PASSED" "$work/run.log"; then
    echo "KILLED $id ($unit $class $operator) by $test"
  elif [ -f "$equivalent_file" ] && grep -qE "^$id\b" "$equivalent_file"; then
    echo "EQUIVALENT $id: proved by $(grep -E "^$id\b" "$equivalent_file" | cut -d' ' -f2-)"
  elif [ -f "$waived_file" ] && grep -qE "^$id\b" "$waived_file"; then
    echo "WAIVED $id: $(grep -E "^$id\b" "$waived_file")"
  else
    echo "SURVIVED $id ($unit $file:$line) against $test"
  fi
}
export -f one
export root build flags waived_file equivalent_file

enabled=$(grep -vE '^\s*(#|$)' "$units_file" | awk '{print $1}' | tr '\n' '|')
tail -n +2 "$table" | awk -F'\t' -v units="|$enabled" 'index(units, "|" $2 "|") > 0' \
  | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'one "$1"' _ {} | sort > "$build/results.txt"
cat "$build/results.txt"

killed=$(grep -c '^KILLED' "$build/results.txt")
survived=$(grep -c '^SURVIVED' "$build/results.txt")
broken=$(grep -cE '^(BROKEN|GONE)' "$build/results.txt")
waived=$(grep -c '^WAIVED' "$build/results.txt")
equivalent=$(grep -c '^EQUIVALENT' "$build/results.txt")
total=$(tail -n +2 "$table" | wc -l)
ran=$((killed + survived + broken + waived + equivalent))
echo "mutants: $ran of $total rows run, $killed killed, $survived survived, $equivalent equivalent, $waived waived, $broken broken or gone"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$ran" -gt 0 ]
