#!/usr/bin/env bash
# Lint, elaboration, tests, mutants and proofs with one pass/fail count
set -u
mkdir -p build/logs
pass=0
fail=0
skip=0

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
  "$@" 2>&1 | tee "build/logs/ci-$name.log" | grep -E "^(PASS|FAIL|SKIP)"
  local line
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "build/logs/ci-$name.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "FAIL $name: no summary line"
    fail=$((fail + 1))
    return
  fi
  pass=$((pass + $(echo "$line" | cut -d' ' -f1)))
  fail=$((fail + $(echo "$line" | cut -d' ' -f3)))
  skip=$((skip + $(echo "$line" | sed -n 's/.*failed, \([0-9]*\) skipped.*/\1/p' | grep . || echo 0)))
}

step lint-verilator make --no-print-directory lint-verilator
step lint-slang make --no-print-directory lint-slang
step elab make --no-print-directory elab
step regs-header-current bash -c 'python3 scripts/gen_regs_header.py rtl/orb_macsec_defs.vh build/orb_macsec_regs.h && cmp build/orb_macsec_regs.h sw/orb_macsec_regs.h'
counted test scripts/run_tests.sh dv/lists
# The proofs share the machine with the mutants, which leave cores idle
# while they copy trees and wait on builds
make --no-print-directory formal >build/logs/ci-formal.run 2>&1 &
formal_pid=$!
counted mutants python3 scripts/mutants.py run
wait $formal_pid
counted formal cat build/logs/ci-formal.run

echo "$pass passed, $fail failed, $skip skipped"
[ "$fail" -eq 0 ]
