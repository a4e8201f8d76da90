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
  if timeout "${TEST_LIMIT:-3600}" $MAKE --no-print-directory "test-$name" > "$log_dir/$name.log" 2>&1; then
    echo "PASS $name ($((SECONDS - start)) s)" | tee "$log_dir/$name.result"
  else
    echo "FAIL $name ($((SECONDS - start)) s), log $log_dir/$name.log" | tee "$log_dir/$name.result"
  fi
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# A test without a result did not run, which fails like any other failure.
# A test in KNOWN_FAILING that fails is reported but does not fail the run;
# each is listed in doc/known_issues.rst.
summary() {
  local log_dir=$1
  local summary_file=$2
  shift 2
  local passed=0
  local failed=0
  local known=0
  local known_names=""
  local name
  for name in "$@"; do
    if grep -q '^PASS' "$log_dir/$name.result" 2> /dev/null; then
      passed=$((passed + 1))
    elif [[ " ${KNOWN_FAILING:-} " == *" $name "* ]]; then
      known=$((known + 1))
      known_names="$known_names $name"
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
