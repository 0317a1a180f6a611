#!/usr/bin/env bash
# A test passes when it exits with status 0, prints a line starting with "TEST PASSED" and
# prints no "TEST FAILED", "%Error" or "%Fatal". Each line of dv/known_failing.txt holds a test
# id (unit/<name>, large/<name> or small/<name>) followed by the reason.
set -uo pipefail

out=${OUT:?}
seed=${SEED:?}
limit=${TEST_TIMEOUT:?}
read -r -a sim_flags <<<"${SIM_FLAGS:-}"
known_list=dv/known_failing.txt

passed=0
failed=0
known_failed=0

is_known() {
  [[ -f $known_list ]] && grep -Eq "^[[:space:]]*$1([[:space:]]|$)" "$known_list"
}

record() {
  local id=$1 outcome=$2 detail=${3:-}
  if [[ $outcome == pass ]]; then
    passed=$((passed + 1))
    echo "PASS $id"
  elif is_known "$id"; then
    failed=$((failed + 1))
    known_failed=$((known_failed + 1))
    echo "FAIL $id ($detail, known issue)"
  else
    failed=$((failed + 1))
    echo "FAIL $id ($detail)"
  fi
}

build() {
  local dir=$1 top=$2
  shift 2
  mkdir -p "$dir"
  echo "building $top in $dir"
  verilator "${sim_flags[@]}" --top-module "$top" -Mdir "$dir" -o "V$top" "$@" >"$dir/build.log" 2>&1
}

run() {
  local id=$1 binary=$2 log=$3 status
  shift 3
  timeout "$limit" "$binary" "+verilator+seed+$seed" +verilator+rand+reset+2 "+seed=$seed" "$@" \
    >"$log" 2>&1
  status=$?
  if ((status == 124)); then
    record "$id" fail "timed out after $limit s, $log"
  elif ((status != 0)); then
    record "$id" fail "exit status $status, $log"
  elif grep -Eq '%Error|%Fatal|TEST FAILED' "$log"; then
    record "$id" fail "error reported in $log"
  elif ! grep -q '^TEST PASSED' "$log"; then
    record "$id" fail "no TEST PASSED line in $log"
  else
    record "$id" pass
  fi
  grep '^FIGURE' "$log" | sed "s|^|  $id: |"
  return 0
}

# unit testbenches
for test in ${UNIT_TESTS:-}; do
  dir=$out/unit/$test
  if build "$dir" "$test" -f dv/unit/unit.f; then
    run "unit/$test" "$dir/V$test" "$dir/run.log"
  else
    record "unit/$test" fail "build failed, $dir/build.log"
  fi
done

# top-level tests, one testbench build per build of the design
for build_name in ${BUILDS:?}; do
  list=TESTS_$build_name
  tests=${!list:-}
  if [[ -z ${tests//[[:space:]]/} ]]; then
    record "$build_name" fail "no tests listed for this build in dv/tests.mk"
    continue
  fi
  dir=$out/$build_name
  if build "$dir" tb_top -f "dv/sim_$build_name.f"; then
    for test in $tests; do
      run "$build_name/$test" "$dir/Vtb_top" "$dir/$test.log" "+test=$test"
    done
  else
    for test in $tests; do
      record "$build_name/$test" fail "build failed, $dir/build.log"
    done
  fi
done

# known issues still run and print FAIL, but are reported apart from the count below
if ((known_failed > 0)); then
  echo "known failing, listed in $known_list: $known_failed"
fi
echo "$passed passed, $((failed - known_failed)) failed"

((passed + failed > 0)) || exit 1
((failed == known_failed))
