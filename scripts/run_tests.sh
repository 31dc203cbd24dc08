#!/usr/bin/env bash
# Run make test targets, a few at a time, and print the summary line
# An argument --then waits for every test started before it.
set -uo pipefail

make_command=${MAKE:-make}
target_prefix=${TEST_TARGET_PREFIX:-test-}
results_dir=${RESULTS_DIR:-build/results}
test_timeout=${TEST_TIMEOUT:-900}
test_jobs=${TEST_JOBS:-2}
known_issues_file=${KNOWN_ISSUES:-dv/known_issues.txt}
read -r -a make_args <<<"${TEST_MAKE_ARGS:-}"

mkdir -p "$results_dir"

# Known issues: a test name and its reason on each line
declare -A known_reason=()
if [[ -f $known_issues_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known_reason[$name]=$reason
  done <"$known_issues_file"
fi

# One test: its result is printed when it ends and its verdict kept in a file
run_one() {
  local name=$1
  local log="$results_dir/$name.log"
  local verdict="$results_dir/$name.verdict"
  local start=$SECONDS
  timeout "$test_timeout" "$make_command" --no-print-directory "${make_args[@]}" "$target_prefix$name" >"$log" 2>&1 </dev/null
  local status=$?
  local elapsed=$((SECONDS - start))

  # A test passes only if it exits cleanly, says PASS and says no FAIL.
  if [[ $status -eq 0 ]] && grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"; then
    echo "PASS $name (${elapsed} s)"
    if [[ -n ${known_reason[$name]+set} ]]; then
      echo "     $name passes and can leave the known-issues list"
    fi
    echo pass >"$verdict"
    return
  fi
  local why
  if [[ $status -eq 124 ]]; then
    why="wall-clock time-out after ${test_timeout} s"
  elif [[ $status -ne 0 ]]; then
    why="exit status $status"
  else
    why="no PASS line, or a FAIL line"
  fi
  if [[ -n ${known_reason[$name]+set} ]]; then
    echo "KNOWN-FAIL $name ($why): ${known_reason[$name]}"
    echo known >"$verdict"
  else
    {
      echo "FAIL $name ($why), log in $log"
      tail -n 20 "$log" | sed 's/^/     | /'
    }
    echo fail >"$verdict"
  fi
}

names=()
for name in "$@"; do
  if [[ $name == --then ]]; then
    wait
    continue
  fi
  names+=("$name")
  rm -f "$results_dir/$name.verdict"
  while [[ $(jobs -rp | wc -l) -ge $test_jobs ]]; do
    wait -n
  done
  run_one "$name" &
done
wait

passed=0
failed=0
known_failed=0
for name in "${names[@]}"; do
  verdict=$(cat "$results_dir/$name.verdict" 2>/dev/null)
  case $verdict in
    pass) passed=$((passed + 1)) ;;
    known) known_failed=$((known_failed + 1)) ;;
    fail) failed=$((failed + 1)) ;;
    *)
      echo "FAIL $name (no verdict)"
      failed=$((failed + 1))
      ;;
  esac
done

if [[ $known_failed -gt 0 ]]; then
  echo "$known_failed known issues failed and are not counted"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
