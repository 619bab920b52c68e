#!/usr/bin/env bash
# builds and runs the test benches listed in dv/tests/<suite>/*.list
# each line: <bench> <run name> [plusargs...]
set -u
suite=$1
known=dv/tests/known_issues.list
jobs=${JOBS:-4}
build=$(realpath -m "${BUILD:-build}")
list=$build/$suite.list

cov=$build/cov/$suite
rm -rf "$cov"
mkdir -p "$build" "$cov"
ls dv/tests/$suite/*.list > /dev/null 2>&1 || { echo "no test lists in dv/tests/$suite"; exit 1; }
# RUNS, an extended regex, keeps only the lines whose bench/name matches it
if [ -n "${RUNS:-}" ]; then
  cat dv/tests/$suite/*.list | awk -v runs="$RUNS" '/^[[:space:]]*(#|$)/ || ($1 "/" $2) ~ runs' > "$list"
  grep -qvE '^\s*(#|$)' "$list" || { echo "no run in dv/tests/$suite matches $RUNS"; exit 1; }
else
  cat dv/tests/$suite/*.list > "$list"
fi

build_one() {
  bench=$1
  mkdir -p "$BUILD/tests/$bench"
  rm -f "$BUILD/tests/$bench/sim"
  TIMEFORMAT='%R %U %S'
  if { time make -s tb TB="$bench" BUILD="$BUILD" > /dev/null 2>&1; } 2> "$BUILD/tests/$bench/build.time"
  then
    awk -v bench="$bench" '{printf "built %s %.0fs %.0f CPU-s\n", bench, $1, $2 + $3}' \
      "$BUILD/tests/$bench/build.time"
  else
    echo "build failed: $bench"
  fi
}
export -f build_one
export BUILD=$build COV=$cov

benches=$(grep -vE '^\s*(#|$)' "$list" | awk '{print $1}' | sort -u)
echo "$benches" | xargs -P "$jobs" -I{} bash -c 'build_one {}' > "$build/builds_$suite.txt"
sort "$build/builds_$suite.txt"
grep '^build failed' "$build/builds_$suite.txt" > "$build/build_failures.txt"

run_one() {
  line="$1"
  set -- $line
  bench=$1; name=$2; shift 2
  log="$BUILD/tests/$bench/$name.log"
  # a line may set its own limit in seconds with +run_timeout=N
  limit=$RUN_TIMEOUT
  for arg in "$@"; do
    case $arg in +run_timeout=*) limit=${arg#+run_timeout=} ;; esac
  done
  # a binary left by an earlier or orphaned build must not stand in for a failed one
  if grep -qx "build failed: $bench" "$BUILD/build_failures.txt"; then
    echo "FAIL $bench/$name (build failed)"; return
  fi
  if [ ! -x "$BUILD/tests/$bench/sim" ]; then
    echo "FAIL $bench/$name (no binary)"; return
  fi
  TIMEFORMAT='%R %U %S'
  # Each run gets its own session, because the kernel's autogroup scheduling otherwise gives all
  # runs of the suite one CPU share between them when other sessions load the machine. The log is
  # line-buffered, so that a run stopped by the time limit leaves its log up to that point.
  { time timeout "$limit" setsid -w stdbuf -oL "$BUILD/tests/$bench/sim" \
      +verilator+rand+reset+2 \
      +verilator+coverage+file+"$COV/$bench.$name.dat" "$@" > "$log" 2>&1; } 2> "$log.time"
  rc=$?
  took=$(awk '{printf "%.0fs %.0f CPU-s", $1, $2 + $3}' "$log.time")
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -qE "^(TEST FAILED|%Error)" "$log"; then
    echo "PASS $bench/$name $took"
  else
    echo "FAIL $bench/$name $took (rc=$rc, $log)"
  fi
}
export -f run_one
export RUN_TIMEOUT=${RUN_TIMEOUT:-1200}

grep -vE '^\s*(#|$)' "$list" | xargs -P "$jobs" -I{} bash -c 'run_one "{}"' > "$build/results_$suite.txt"
sort "$build/results_$suite.txt"

pass=0; fail=0; known_fail=0
while read -r status id rest; do
  if [ "$status" = PASS ]; then
    pass=$((pass + 1))
  elif [ -f "$known" ] && grep -qE "^$id( |$)" "$known"; then
    known_fail=$((known_fail + 1))
    echo "known issue: $id"
  else
    fail=$((fail + 1))
  fi
done < "$build/results_$suite.txt"

echo "known issues failing: $known_fail"
awk '/^built/ {cpu += $4} END {printf "bench builds: %.0f CPU-s\n", cpu}' "$build/builds_$suite.txt"
awk '{cpu += $4} END {printf "runs: %.0f CPU-s\n", cpu}' "$build/results_$suite.txt"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $((pass + known_fail)) -gt 0 ]
