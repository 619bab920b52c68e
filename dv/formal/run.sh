#!/usr/bin/env bash
# runs every proof listed in dv/formal/proofs.list and fails unless each one passes
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${BUILD:-$root/build}")/formal
jobs=${JOBS:-2}
mkdir -p "$build"

one() {
  set -- $1
  sby_file=$1; task=${2:-}
  name=$(basename "$sby_file" .sby)${task:+_$task}
  TIMEFORMAT='%R %U %S'
  { time (cd "$root/dv/formal" && sby -f -d "$build/$name" "$sby_file" $task \
      > "$build/$name.log" 2>&1); } 2> "$build/$name.time"
  took=$(awk '{printf "%.0fs %.0f CPU-s", $1, $2 + $3}' "$build/$name.time")
  if grep -q "DONE (PASS" "$build/$name.log"; then
    echo "PASS $name $took"
  else
    status=$(grep -oE "DONE \([A-Z]+" "$build/$name.log" | tail -n 1 | cut -d'(' -f2)
    echo "FAIL $name ${status:-no status} $took ($build/$name.log)"
  fi
}
export -f one
export root build

grep -vE '^\s*(#|$)' "$root/dv/formal/proofs.list" | tr '\n' '\0' \
  | xargs -0 -P "$jobs" -I{} bash -c 'one "$1"' _ {} | sort > "$build/results.txt"
cat "$build/results.txt"
pass=$(grep -c '^PASS' "$build/results.txt")
fail=$(grep -c '^FAIL' "$build/results.txt")
awk '{cpu += $4} END {printf "formal: %.0f CPU-s\n", cpu}' "$build/results.txt"
echo "$pass proved, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
