#!/bin/sh
set -eu

# -x: the run must end in a property failure
expect=pass
if [ "$1" = "-x" ]; then
  expect=fail
  shift
fi
model=$1
name=$2
dir=$3
threads=$4
shift 4
limit=${RUN_LIMIT:-300}

if ! command -v rumur > /dev/null; then
  echo "$name: FAIL, rumur is not installed (Debian package rumur)"
  exit 1
fi

mkdir -p "$dir"
src="$dir/$name.m"
cp "$model" "$src"
for setting in "$@"; do
  key=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $key : " "$src"; then
    echo "$name: FAIL, the model has no constant $key"
    exit 1
  fi
  sed -i "s/^\(  $key : \)[^;]*;/\1$value;/" "$src"
done

rumur --quiet --threads "$threads" --output "$dir/$name.c" "$src"
cc -O2 -mcx16 -o "$dir/$name" "$dir/$name.c" -lpthread

# the limit is processor time, so that a loaded machine does not fail a run
start=$(date +%s)
set +e
(ulimit -t "$limit"; exec timeout $((limit * 4)) "$dir/$name") > "$dir/$name.log" 2>&1
status=$?
set -e
seconds=$(($(date +%s) - start))

summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in [0-9]+s\.' "$dir/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')
first=$(grep -A 2 "The following is the error trace for the error:" "$dir/$name.log" | sed -n "3p" | sed -e "s/^[[:space:]]*//" -e "s/^Assertion failed: [^ ]*: /assertion failed: /")
if [ -z "$first" ]; then
  first=$(grep -m 1 -E "liveness property .* violated" "$dir/$name.log" | sed -e "s/^[[:space:]]*//" -e "s/:$//")
fi
missed=$(grep -E 'cover ".*" not hit' "$dir/$name.log" | sed 's/^[[:space:]]*//' || true)

if [ "$status" -eq 124 ] || [ "$status" -gt 128 ]; then
  echo "$name: FAIL, no result within ${limit}s of processor time (exit status $status)"
  exit 1
fi
if [ -z "$summary" ]; then
  echo "$name: FAIL, no state count in $dir/$name.log (exit status $status)"
  exit 1
fi

if [ "$expect" = pass ]; then
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$dir/$name.log"; then
    echo "$name: pass, $summary (${seconds}s wall)"
    exit 0
  fi
  echo "$name: FAIL, $summary"
  [ -n "$first" ] && echo "  $first"
  [ -n "$missed" ] && echo "$missed" | sed 's/^/  /'
  echo "  trace in $dir/$name.log"
  exit 1
fi

if [ "$status" -eq 1 ] && echo "$first" | grep -q -E '^(assertion failed|invariant|liveness property)'; then
  echo "$name: found as expected, $first ($summary)"
  exit 0
fi
echo "$name: FAIL, expected a property failure (exit status $status)"
[ -n "$first" ] && echo "  $first"
[ -n "$missed" ] && echo "$missed" | sed 's/^/  /'
exit 1
