#!/usr/bin/env bash
# A test passes when it exits with status 0, prints a line starting with "TEST PASSED" and
# prints no "TEST FAILED", "%Error" or "%Fatal". Each line of dv/known_failing.txt holds a test
# id (unit/<name>, large/<name>, small/<name> or <sweep build>/<name>) followed by the reason.
set -uo pipefail

out=${OUT:?}
seed=${SEED:?}
limit=${TEST_TIMEOUT:?}
jobs=${JOBS:-$(nproc)}
read -r -a sim_flags <<<"${SIM_FLAGS:-}"
known_list=dv/known_failing.txt

# build list: directory, top module, file list and overrides; test list: id, build directory, test
builds=()
tests=()

for build_name in ${BUILDS:-}; do
  list=TESTS_$build_name
  names=${!list:-}
  if [[ -z ${names//[[:space:]]/} ]]; then
    tests+=("$build_name|none|")
    continue
  fi
  builds+=("$out/$build_name|tb_top|-f dv/sim_$build_name.f")
  for test in $names; do
    tests+=("$build_name/$test|$out/$build_name|$test")
  done
done

# extra builds with swept parameters, each name:build:overrides:tests with commas inside
sweep_rows=()
for entry in ${SWEEP_BUILDS:-}; do
  IFS=: read -r name build_name overrides names <<<"$entry"
  builds+=("$out/sweep/$name|tb_top|-f dv/sim_$build_name.f ${overrides//,/ }")
  parameters=${overrides//-G/}
  sweep_rows+=("$name|$build_name ${parameters//,/ }|$out/sweep/$name|${names//,/ }")
  for test in ${names//,/ }; do
    tests+=("$name/$test|$out/sweep/$name|$test")
  done
done

# unit testbenches build last, because their tests are the shortest
unit_tests=()
for test in ${UNIT_TESTS:-}; do
  builds+=("$out/unit/$test|$test|-f dv/unit/unit.f")
  unit_tests+=("unit/$test|$out/unit/$test|")
done
tests=("${unit_tests[@]}" "${tests[@]}")

build_one() {
  local dir top args started
  IFS='|' read -r dir top args <<<"$1"
  mkdir -p "$dir"
  rm -f "$dir/built" "$dir/build.seconds"
  started=$SECONDS
  # shellcheck disable=SC2086
  if verilator "${sim_flags[@]}" -j "$2" --top-module "$top" -Mdir "$dir" -o "V$top" $args \
    >"$dir/build.log" 2>&1; then
    touch "$dir/built"
  fi
  echo $((SECONDS - started)) >"$dir/build.seconds"
}

run_one() {
  local id dir test binary log status result started
  IFS='|' read -r id dir test <<<"$1"
  result=$out/results/${id//\//.}
  if [[ $dir == none ]]; then
    echo "fail|no tests listed for this build in dv/tests.mk" >"$result"
    return
  fi
  if [[ ! -f $dir/built ]]; then
    echo "fail|build failed, $dir/build.log" >"$result"
    return
  fi
  binary=$(ls "$dir"/V* | head -n 1)
  log=$dir/${test:-run}.log
  started=$SECONDS
  timeout "$limit" "$binary" "+verilator+seed+$seed" +verilator+rand+reset+2 "+seed=$seed" \
    "+verilator+coverage+file+$out/coverage/${id//\//.}.dat" ${test:+"+test=$test"} >"$log" 2>&1
  status=$?
  echo $((SECONDS - started)) >"$dir/${test:-run}.seconds"
  if ((status == 124)); then
    echo "fail|timed out after $limit s, $log" >"$result"
  elif ((status != 0)); then
    echo "fail|exit status $status, $log" >"$result"
  elif grep -Eq '%Error|%Fatal|TEST FAILED' "$log"; then
    echo "fail|error reported in $log" >"$result"
  elif ! grep -q '^TEST PASSED' "$log"; then
    echo "fail|no TEST PASSED line in $log" >"$result"
  else
    echo "pass|" >"$result"
  fi
  grep '^FIGURE' "$log" | sed "s|^|  $id: |" >>"$result"
}

rm -rf "$out/results" "$out/coverage"
mkdir -p "$out/results" "$out/coverage"

# At most BUILD_PARALLEL testbenches (default 2) build at once, because a build takes several
# gigabytes while compiling. The tests of a build start as soon as it is done, on the cores that
# the builds leave free. A build is counted as half the cores it is given, because its Verilator
# pass runs on one core before the C++ compile spreads out.
parallel=${BUILD_PARALLEL:-2}
per_build=$((jobs / parallel > 0 ? jobs / parallel : 1))
build_share=$((per_build / 2 > 0 ? per_build / 2 : 1))
echo "building ${#builds[@]} testbenches, $parallel at a time, and running ${#tests[@]} tests on $jobs cores"

declare -A running=()
ready=()
for entry in "${tests[@]}"; do
  IFS='|' read -r _ dir _ <<<"$entry"
  [[ $dir == none ]] && ready+=("$entry")
done
next_build=0
building=0
busy=0

while true; do
  while ((next_build < ${#builds[@]} && building < parallel && busy + build_share <= jobs)); do
    build_one "${builds[next_build]}" "$per_build" &
    running[$!]=${builds[next_build]%%|*}
    next_build=$((next_build + 1))
    building=$((building + 1))
    busy=$((busy + build_share))
  done
  while ((${#ready[@]} > 0 && busy < jobs)); do
    run_one "${ready[0]}" &
    running[$!]=test
    ready=("${ready[@]:1}")
    busy=$((busy + 1))
  done
  ((${#running[@]} > 0)) || break

  wait -n -p finished
  done_dir=${running[$finished]}
  unset "running[$finished]"
  if [[ $done_dir == test ]]; then
    busy=$((busy - 1))
    continue
  fi
  building=$((building - 1))
  busy=$((busy - build_share))
  for entry in "${tests[@]}"; do
    IFS='|' read -r _ dir _ <<<"$entry"
    [[ $dir == "$done_dir" ]] && ready+=("$entry")
  done
done

passed=0
failed=0
known_failed=0
for entry in "${tests[@]}"; do
  id=${entry%%|*}
  result=$out/results/${id//\//.}
  IFS='|' read -r outcome detail <"$result"
  if [[ $outcome == pass ]]; then
    passed=$((passed + 1))
    echo "PASS $id"
  elif [[ $detail != "build failed"* && -f $known_list ]] &&
    grep -Eq "^[[:space:]]*$id([[:space:]]|$)" "$known_list"; then
    failed=$((failed + 1))
    known_failed=$((known_failed + 1))
    echo "FAIL $id ($detail, known issue)"
  else
    failed=$((failed + 1))
    echo "FAIL $id ($detail)"
  fi
  tail -n +2 "$result"
done

# A testbench that does not build fails the run even when its tests are known issues.
build_failed=0
for entry in "${builds[@]}"; do
  dir=${entry%%|*}
  if [[ ! -f $dir/built ]]; then
    build_failed=$((build_failed + 1))
    echo "FAIL build of $dir, see $dir/build.log"
  fi
done

# swept builds, one row per test
if ((${#sweep_rows[@]} > 0)); then
  echo
  echo "| Build | Parameters | Build time | Test | Result | Test time |"
  echo "| --- | --- | --- | --- | --- | --- |"
  for row in "${sweep_rows[@]}"; do
    IFS='|' read -r name parameters dir names <<<"$row"
    label=$name
    build_time=none
    [[ -f $dir/build.seconds ]] && build_time="$(<"$dir/build.seconds") s"
    [[ -f $dir/built ]] || build_time="$build_time, build failed"
    for test in $names; do
      id=$name/$test
      IFS='|' read -r outcome detail <"$out/results/${id//\//.}"
      if [[ $outcome == pass ]]; then
        outcome=pass
      elif [[ $detail != "build failed"* && -f $known_list ]] &&
        grep -Eq "^[[:space:]]*$id([[:space:]]|$)" "$known_list"; then
        outcome="fail, known issue"
      else
        outcome=FAIL
      fi
      test_time=none
      [[ -f $dir/$test.seconds ]] && test_time="$(<"$dir/$test.seconds") s"
      echo "| $label | $parameters | $build_time | $test | $outcome | $test_time |"
      label=
      parameters=
      build_time=
    done
  done
  echo
fi
echo "elapsed time $SECONDS s"

# known issues still run and print FAIL, but are reported apart from the count below
if ((known_failed > 0)); then
  echo "known failing, listed in $known_list: $known_failed"
fi
echo "$passed passed, $((failed - known_failed)) failed"

((passed + failed > 0)) || exit 1
((build_failed == 0)) || exit 1
((failed == known_failed))
