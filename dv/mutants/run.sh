#!/usr/bin/env bash
# applies each enabled mutant of dv/mutants/mutants.tsv to a copy of rtl/ and runs its test
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}/mutants
table=$root/dv/mutants/mutants.tsv
units_file=$root/dv/mutants/units.txt
waived_file=$root/dv/mutants/waived.txt
mkdir -p "$build"

[ -f "$table" ] || { echo "missing $table"; exit 1; }
[ -f "$units_file" ] || { echo "missing $units_file"; exit 1; }
enabled=$(grep -vE '^\s*(#|$)' "$units_file" | awk '{print $1}')

killed=0; survived=0; skipped=0; broken=0
while IFS=$'\t' read -r id unit file line class operator old new test; do
  [ "$id" = id ] && continue
  if ! echo "$enabled" | grep -qx "$unit"; then
    skipped=$((skipped + 1)); continue
  fi
  if [ -z "$test" ]; then
    echo "FAIL $id: no test named"; survived=$((survived + 1)); continue
  fi
  work=$build/$id
  rm -rf "$work"; mkdir -p "$work"
  cp -r "$root/rtl" "$work/rtl"
  ln -s "$root/dv" "$work/dv"
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "FAIL $id: line $file:$line no longer reads as the table says"; survived=$((survived + 1)); continue
  fi
  python3 - "$work/$file" "$line" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  bench=${test%%:*}
  args=${test#*:}; [ "$args" = "$test" ] && args=""
  mkdir -p "$work/obj"
  if ! (cd "$work" && HWK_ROOT=$work verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O2 -j 2 +incdir+$work/rtl/common +incdir+$work/dv/env \
      -Mdir "$work/obj" -f "$work/dv/tests/$bench.f" --top-module "tb_$bench" -o "$work/sim" \
      > "$work/build.log" 2>&1) ; then
    echo "BROKEN $id: does not build ($work/build.log)"; broken=$((broken + 1)); continue
  fi
  HWK_ROOT=$work timeout 600 "$work/sim" +verilator+rand+reset+2 $args > "$work/run.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] || grep -qE "^TEST FAILED|%Error|Assertion failed|watchdog" "$work/run.log"; then
    echo "KILLED $id ($unit $class $operator) by $test"; killed=$((killed + 1))
  elif [ -f "$waived_file" ] && grep -qE "^$id\b" "$waived_file"; then
    echo "WAIVED $id: $(grep -E "^$id\b" "$waived_file")"
  else
    echo "SURVIVED $id ($unit $file:$line) against $test"; survived=$((survived + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken broken, $skipped not enabled"
[ $survived -eq 0 ] && [ $broken -eq 0 ]
