#!/usr/bin/env bash
# ============================================================================
# run_tests.sh
# Runs the registered tests and prints one summary line
# ============================================================================

set -uo pipefail

log_dir=$1
shift
mkdir -p "$log_dir"
rm -f "$log_dir"/*.log "$log_dir"/*.result "$log_dir"/summary.txt

run_one() {
  local name=$1
  local start=$SECONDS
  if $MAKE --no-print-directory "test-$name" > "$log_dir/$name.log" 2>&1; then
    echo "PASS $name ($((SECONDS - start)) s)" | tee "$log_dir/$name.result"
  else
    echo "FAIL $name ($((SECONDS - start)) s), log $log_dir/$name.log" | tee "$log_dir/$name.result"
  fi
}
export -f run_one
export log_dir

printf '%s\n' "$@" | xargs -r -P "${TEST_JOBS:-1}" -I {} bash -c 'run_one {}'

# Tail of each failed log. A test in KNOWN_FAILING that fails is reported
# but does not fail the run; each is listed in doc/known_issues.rst.
passed=0
failed=0
known=0
known_names=""
for name in "$@"; do
  if grep -q '^PASS' "$log_dir/$name.result" 2> /dev/null; then
    passed=$((passed + 1))
  elif [[ " ${KNOWN_FAILING:-} " == *" $name "* ]]; then
    known=$((known + 1))
    known_names="$known_names $name"
  else
    failed=$((failed + 1))
    echo "---- $name"
    tail -n 20 "$log_dir/$name.log" 2> /dev/null
  fi
done

if [ "$known" -gt 0 ]; then
  echo "test: $known known failing:$known_names" | tee "$log_dir/known.txt"
fi
echo "test: $passed passed, $failed failed" | tee "$log_dir/summary.txt"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
