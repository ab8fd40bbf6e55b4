#!/usr/bin/env bash
# Lint, elaboration, tests, mutants and proofs with one pass/fail count
set -u
mkdir -p build/logs
pass=0
fail=0
skip=0
begin=$(date +%s)

# Print the free disk of the work tree in GB
free_disk_gb() {
  df -Pk . | awk 'NR == 2 {print int($4 / 1048576)}'
}

# The coverage trees take several GB at their peak, and a run that fills the
# disk fails test by test, so say what the machine has and stop early when
# the disk is short
free_gb=$(free_disk_gb)
min_free_gb=${CI_MIN_FREE_GB:-10}
memory_gb=$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
echo "ci: $(nproc) cores, $memory_gb GB of memory available, $free_gb GB of disk free"
if [ "${free_gb:-0}" -lt "$min_free_gb" ]; then
  echo "FAIL disk: $free_gb GB free, the run needs $min_free_gb GB"
  echo "0 passed, 1 failed"
  exit 1
fi

step() {
  local name=$1
  shift
  echo "ci: $name"
  if "$@" >"build/logs/ci-$name.log" 2>&1; then
    echo "PASS $name"
    pass=$((pass + 1))
  else
    echo "FAIL $name"
    tail -n 30 "build/logs/ci-$name.log"
    fail=$((fail + 1))
  fi
}

# Count the tests and mutants one by one from their summary lines
counted() {
  local name=$1
  shift
  echo "ci: $name"
  "$@" 2>&1 | tee "build/logs/ci-$name.log" | grep --line-buffered -E "^(PASS|FAIL|SKIP|run_tests:|run_coverage:)|: FAIL"
  local line failed
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "build/logs/ci-$name.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "FAIL $name: no summary line"
    fail=$((fail + 1))
    return
  fi
  failed=$(echo "$line" | cut -d' ' -f3)
  pass=$((pass + $(echo "$line" | cut -d' ' -f1)))
  fail=$((fail + failed))
  # Show the tails of the failed tests' logs, which the filter above hides
  if [ "$failed" -gt 0 ]; then
    sed -n '/^--- tail of /,/^run_coverage: [0-9]* tests passed/p' "build/logs/ci-$name.log" | head -n 400
    echo "ci: $(free_disk_gb) GB of disk free now"
  fi
  skip=$((skip + $(echo "$line" | sed -n 's/.*failed, \([0-9]*\) skipped.*/\1/p' | grep . || echo 0)))
}

# Lint, elaboration and the header check run beside the tests, because
# each takes one core
static_checks() {
  step lint-verilator make --no-print-directory lint-verilator
  step lint-slang make --no-print-directory lint-slang
  step elab make --no-print-directory elab
  step regs-header-current bash -c 'python3 scripts/gen_regs_header.py rtl/orb_macsec_defs.vh build/orb_macsec_regs.h && cmp build/orb_macsec_regs.h sw/orb_macsec_regs.h'
  echo "$pass passed, $fail failed"
}
static_checks >build/logs/ci-static.run 2>&1 &
static_pid=$!

# Run every list but long.list in its coverage build, then check the line
# and branch coverage and the cover bins. Elaboration takes up to 6 GB, so
# the tests keep that much for it.
TEST_RESERVE_GB=6 counted test scripts/run_coverage.sh
wait $static_pid
counted static cat build/logs/ci-static.run
if grep -q "^FAIL" build/logs/ci-static.run; then
  grep -v -E "^(PASS|FAIL|ci:)|passed, .* failed$" build/logs/ci-static.run | tail -n 60
fi
echo "ci: tests and static checks done after $(($(date +%s) - begin)) s"

# The proofs run alone, because each has a time-out of five minutes
counted mutants python3 scripts/mutants.py run
counted formal make --no-print-directory formal

echo "ci: $(free_disk_gb) GB of disk free at the end"
times >build/logs/ci-times.txt
echo "ci: done after $(($(date +%s) - begin)) s, processor time $(tail -n 1 build/logs/ci-times.txt)"
echo "$pass passed, $fail failed, $skip skipped"
[ "$fail" -eq 0 ]
