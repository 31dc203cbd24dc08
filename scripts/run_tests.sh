#!/usr/bin/env bash
# Run make test targets one by one and print the summary line
set -uo pipefail

make_command=${MAKE:-make}
results_dir=${RESULTS_DIR:-build/results}
test_timeout=${TEST_TIMEOUT:-900}
known_issues_file=${KNOWN_ISSUES:-dv/known_issues.txt}

mkdir -p "$results_dir"

# Known issues: a test name and its reason on each line
declare -A known_reason=()
if [[ -f $known_issues_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known_reason[$name]=$reason
  done <"$known_issues_file"
fi

passed=0
failed=0
known_failed=0

for name in "$@"; do
  log="$results_dir/$name.log"
  start=$SECONDS
  timeout "$test_timeout" "$make_command" --no-print-directory "test-$name" >"$log" 2>&1 </dev/null
  status=$?
  elapsed=$((SECONDS - start))

  # A test passes only if it exits cleanly, says PASS and says no FAIL.
  if [[ $status -eq 0 ]] && grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"; then
    echo "PASS $name (${elapsed} s)"
    passed=$((passed + 1))
    if [[ -n ${known_reason[$name]+set} ]]; then
      echo "     $name passes and can leave the known-issues list"
    fi
    continue
  fi

  if [[ $status -eq 124 ]]; then
    why="wall-clock time-out after ${test_timeout} s"
  elif [[ $status -ne 0 ]]; then
    why="exit status $status"
  else
    why="no PASS line, or a FAIL line"
  fi

  if [[ -n ${known_reason[$name]+set} ]]; then
    echo "KNOWN-FAIL $name ($why): ${known_reason[$name]}"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $name ($why), log in $log"
    tail -n 20 "$log" | sed 's/^/     | /'
    failed=$((failed + 1))
  fi
done

if [[ $known_failed -gt 0 ]]; then
  echo "$known_failed known issues failed and are not counted"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
