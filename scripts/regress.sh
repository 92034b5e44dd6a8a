#!/usr/bin/env bash
# Runs every test of a list in parallel and prints one result line per test.
set -uo pipefail

list=${1:-dv/tests/regress.list}
jobs=${2:-2}
known=dv/tests/known_fail.list
out=build/$(basename "$list" .list)
rm -rf "$out"
mkdir -p "$out"
start=$SECONDS

run_one() {
  local name=$1 seed=$2 max_line=$3
  local log=$out/${1//\//_}_$2.log
  local start=$SECONDS
  if [[ $name == unit/* ]]; then
    timeout 1800 make -s unit UNIT="${name#unit/}" SEED="$seed" > "$log" 2>&1
  else
    timeout 3600 make -s test TEST="$name" SEED="$seed" MAX_LINE="$max_line" > "$log" 2>&1
  fi
  local rc=$?
  local verdict=FAIL
  if [[ $rc -eq 0 ]] && grep -q "^PASS ${name##*/}\b" "$log"; then
    verdict=PASS
  fi
  echo "$verdict $name $seed $((SECONDS - start))s" > "$log.result"
}
export -f run_one
export out

# The full-size builds run longest, so they start first.
grep -Ev '^\s*(#|$)' "$list" | awk '{print ($3 == 2160 ? 0 : 1), $0}' | sort -s -k1,1n | cut -d' ' -f2- \
  | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

passed=0
failed=0
known_failed=0
while read -r verdict name seed secs; do
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    if grep -Eq "^${name}\s+${seed}\b" "$known" 2>/dev/null; then
      echo "PASS $name $seed $secs (listed as a known failure: now passes)"
    else
      echo "PASS $name $seed $secs"
    fi
  elif grep -Eq "^${name}\s+${seed}\b" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "KNOWN-FAIL $name $seed $secs (see doc/known_issues.rst)"
  else
    failed=$((failed + 1))
    echo "FAIL $name $seed $secs (log: $out/${name//\//_}_$seed.log)"
  fi
done < <(cat "$out"/*.result 2>/dev/null | sort -k2)

total=$((passed + failed + known_failed))
if [[ $total -eq 0 ]]; then
  echo "regress: no test ran"
  exit 1
fi
echo "$known_failed known failures listed in doc/known_issues.rst"
echo "regress: $list in $((SECONDS - start)) s"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
