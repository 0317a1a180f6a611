#!/usr/bin/env bash
# Runs every proof in dv/formal/*.sby. A proof passes only when sby ends with PASS. A failed,
# undecided, timed-out or crashed proof fails the run, as does an empty proof list.
set -uo pipefail

out=${OUT:?}
jobs=${JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-900}

mapfile -t proofs < <(ls dv/formal/*.sby 2>/dev/null)
if ((${#proofs[@]} == 0)); then
  echo "error: no proofs found in dv/formal" >&2
  exit 1
fi

rm -rf "$out"
mkdir -p "$out"

prove_one() {
  local file=$1 name
  name=$(basename "$file" .sby)
  timeout "$limit" sby -f -d "$out/$name" "$file" >"$out/$name.log" 2>&1
  local status=$?
  if ((status == 124)); then
    echo "fail|timed out after $limit s" >"$out/$name.result"
  elif [[ -f $out/$name/status ]] && grep -q '^PASS' "$out/$name/status"; then
    echo "pass|$(grep -hE '^(mode|depth) ' "$file" | tr '\n' ' ')" >"$out/$name.result"
  else
    echo "fail|$(head -c 200 "$out/$name/status" 2>/dev/null || echo "no status, exit $status")" >"$out/$name.result"
  fi
}

export -f prove_one
export out limit

printf '%s\n' "${proofs[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'prove_one "$1"' _ {}

passed=0
failed=0
for file in "${proofs[@]}"; do
  name=$(basename "$file" .sby)
  IFS='|' read -r outcome detail <"$out/$name.result"
  if [[ $outcome == pass ]]; then
    passed=$((passed + 1))
    echo "PASS formal/$name ($detail)"
  else
    failed=$((failed + 1))
    echo "FAIL formal/$name ($detail, $out/$name.log)"
  fi
done

echo "$passed passed, $failed failed"
((failed == 0))
