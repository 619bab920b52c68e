#!/usr/bin/env bash
# builds and runs the test benches listed in dv/tests/<suite>/*.list
# each line: <bench> <run name> [plusargs...]
set -u
suite=$1
known=dv/tests/known_issues.list
jobs=${JOBS:-4}
build=$(realpath -m "${BUILD:-build}")
list=$build/$suite.list

mkdir -p "$build"
ls dv/tests/$suite/*.list > /dev/null 2>&1 || { echo "no test lists in dv/tests/$suite"; exit 1; }
cat dv/tests/$suite/*.list > "$list"

benches=$(grep -vE '^\s*(#|$)' "$list" | awk '{print $1}' | sort -u)
echo "$benches" | xargs -P "$jobs" -I{} sh -c "make -s tb TB={} BUILD=$build >/dev/null 2>&1 || echo 'build failed: {}'" | tee "$build/build_failures.txt"

run_one() {
  line="$1"
  set -- $line
  bench=$1; name=$2; shift 2
  log="$BUILD/tests/$bench/$name.log"
  if [ ! -x "$BUILD/tests/$bench/sim" ]; then
    echo "FAIL $bench/$name (no binary)"; return
  fi
  start=$(date +%s)
  timeout "$RUN_TIMEOUT" "$BUILD/tests/$bench/sim" +verilator+rand+reset+2 "$@" > "$log" 2>&1
  rc=$?
  took=$(( $(date +%s) - start ))
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -qE "^(TEST FAILED|%Error)" "$log"; then
    echo "PASS $bench/$name ${took}s"
  else
    echo "FAIL $bench/$name ${took}s (rc=$rc, $log)"
  fi
}
export -f run_one
export BUILD=$build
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
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $((pass + known_fail)) -gt 0 ]
