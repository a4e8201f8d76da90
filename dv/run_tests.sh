#!/usr/bin/env bash
# ============================================================================
# run_tests.sh
# Runs one registered test, or sums up a list of them
# ============================================================================

set -uo pipefail

usage() {
  echo "usage: run_tests.sh run LOG_DIR NAME" >&2
  echo "       run_tests.sh summary LOG_DIR SUMMARY NAME..." >&2
  exit 2
}

# ----------------------------------------------------------------------------
# One test
# ----------------------------------------------------------------------------

# Writes LOG_DIR/NAME.log and LOG_DIR/NAME.result and exits 0 whatever the
# test did, so that make goes on with the others. A run past TEST_LIMIT
# seconds is stopped and fails.
run_one() {
  local log_dir=$1
  local name=$2
  local start=$SECONDS
  mkdir -p "$log_dir"
  rm -f "$log_dir/$name.result"
  local status=0
  timeout "${TEST_LIMIT:-3600}" $MAKE --no-print-directory "test-$name" > "$log_dir/$name.log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    echo "test: $name stopped after ${TEST_LIMIT:-3600} s" >> "$log_dir/$name.log"
  fi
  if [ "$status" -eq 0 ]; then
    echo "PASS $name ($((SECONDS - start)) s)" | tee "$log_dir/$name.result"
  else
    echo "FAIL $name ($((SECONDS - start)) s), log $log_dir/$name.log" | tee "$log_dir/$name.result"
  fi
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# Lines that report an error: the simulator's ERROR and FATAL, Verilator's
# %Error and %Fatal (failed assertions included), make, the trace checker,
# Python, the testbench's own verdicts and run_one's time limit
ERROR_LINES='^(ERROR|FATAL):|%(Error|Fatal)|^make(\[[0-9]+\])?: \*\*\*|illegal under|(^|: )error: '
ERROR_LINES+='|^Traceback |TEST FAILED|^tb: .*( failed| FAILED|errors in |left no |needs a )|^test: '
ERROR_LINES+='|Segmentation fault|Aborted|Killed'

# Error lines of a failed known test that its reason does not cover. The
# line of make that names the test's own target (or, for a Verilator twin,
# that of the test it runs) only repeats the failure, so it is left out.
unexplained() {
  local log=$1
  local name=$2
  local reason=$3
  local own="\\[[^]]*: test-(${name%-vlt}|$name)\\] Error [0-9]+$"
  grep -E "$ERROR_LINES" "$log" | grep -vE "$own" | grep -vE "$reason"
}

# Alternatives of a reason that match no error line of the log
missing() {
  local log=$1
  local reason=$2
  local pattern
  local patterns
  IFS='|' read -r -a patterns <<< "$reason"
  for pattern in "${patterns[@]}"; do
    grep -E "$ERROR_LINES" "$log" 2> /dev/null | grep -qE "$pattern" || echo "$pattern"
  done
}

# A test without a result did not run, which fails like any other failure.
# A test in KNOWN_FAILING counts as known only if it failed, each
# alternative of its reason matches an error line of its log and every error
# line matches its reason. The reason is KNOWN_REASON_NAME in the
# environment, with underscores for dashes, and each such test is listed in
# doc/known_issues.rst. A known failing test that passes fails the run, so
# that it leaves the list before a later failure of it could pass as known.
summary() {
  local log_dir=$1
  local summary_file=$2
  shift 2
  local passed=0
  local failed=0
  local known=0
  local known_names=""
  local name
  local variable
  local reason
  local lines
  for name in "$@"; do
    if [[ " ${KNOWN_FAILING:-} " == *" $name "* ]]; then
      variable="KNOWN_REASON_${name//-/_}"
      reason=${!variable:-}
      if [ ! -f "$log_dir/$name.result" ]; then
        failed=$((failed + 1))
        echo "---- $name did not run"
      elif grep -q '^PASS' "$log_dir/$name.result"; then
        failed=$((failed + 1))
        echo "---- $name passed but is in KNOWN_FAILING"
      elif [ -z "$reason" ]; then
        failed=$((failed + 1))
        echo "---- $name is in KNOWN_FAILING without a reason"
      elif lines=$(missing "$log_dir/$name.log" "$reason") && [ -n "$lines" ]; then
        failed=$((failed + 1))
        echo "---- $name failed without these lines of its known reason:"
        echo "$lines"
        tail -n 20 "$log_dir/$name.log" 2> /dev/null
      elif lines=$(unexplained "$log_dir/$name.log" "$name" "$reason"); then
        failed=$((failed + 1))
        echo "---- $name failed beyond its known reason: $reason"
        head -n 20 <<< "$lines"
      else
        known=$((known + 1))
        known_names="$known_names $name"
      fi
    elif grep -q '^PASS' "$log_dir/$name.result" 2> /dev/null; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      if [ -f "$log_dir/$name.result" ]; then
        echo "---- $name"
        tail -n 20 "$log_dir/$name.log" 2> /dev/null
      else
        echo "---- $name did not run"
      fi
    fi
  done

  mkdir -p "$(dirname "$summary_file")"
  rm -f "$(dirname "$summary_file")/known.txt"
  if [ "$known" -gt 0 ]; then
    echo "test: $known known failing:$known_names" | tee "$(dirname "$summary_file")/known.txt"
  fi
  echo "test: $passed passed, $failed failed" | tee "$summary_file"
  [ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
}

[ $# -ge 2 ] || usage
command=$1
shift
case "$command" in
  run)
    [ $# -eq 2 ] || usage
    run_one "$@"
    ;;
  summary)
    [ $# -ge 2 ] || usage
    summary "$@"
    ;;
  *)
    usage
    ;;
esac
