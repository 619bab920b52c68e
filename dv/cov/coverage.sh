#!/usr/bin/env bash
# merges the coverage files of the last make test and checks them
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${BUILD:-$root/build}")
data=$build/cov/ci
out=$build/cov

command -v verilator_coverage > /dev/null || { echo "missing tool: verilator_coverage"; exit 1; }
ls "$data"/*.dat > /dev/null 2>&1 || { echo "no coverage files in $data, run make test first"; exit 1; }

# every CI run leaves one coverage file, known issues included
missing=0
runs=0
while read -r bench name _; do
  runs=$((runs + 1))
  [ -s "$data/$bench.$name.dat" ] && continue
  echo "no coverage file from $bench/$name"
  missing=$((missing + 1))
done < <(grep -vhE '^\s*(#|$)' "$root"/dv/tests/ci/*.list)
echo "coverage files: $(ls "$data"/*.dat | wc -l) of $runs CI runs"
verilator_coverage -write "$out/merged.dat" "$data"/*.dat || { echo "merge failed"; exit 1; }
verilator_coverage -write-info "$out/merged.info" "$out/merged.dat" > /dev/null \
  || { echo "lcov export failed"; exit 1; }
python3 "$root/dv/cov/cov_report.py" "$out/merged.dat" --missed "$out/missed.txt" \
  | tee "$out/report.txt"
status=${PIPESTATUS[0]}
[ "$missing" -eq 0 ] || { echo "coverage check failed: $missing CI runs left no coverage file"; exit 1; }
exit "$status"
