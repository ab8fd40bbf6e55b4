#!/usr/bin/env bash
# Run the test lists and print a pass/fail summary
#
# Each list file runs in order, and the list files of a folder run in
# parallel, up to one list per core and per 3 GB, because tests of one list
# share build folders and tests of different lists never do.
set -u
# shellcheck source=scripts/lists.sh
source "$(dirname "${BASH_SOURCE[0]}")/lists.sh"
target=${1:-dv/lists}
filter=${2:-}
mkdir -p build/logs
begin=$(date +%s)

run_list() {
  local list=$1
  local name dir args log start
  while read -r name dir args; do
    case "$name" in '' | '#'*) continue ;; esac
    if [ -n "$filter" ] && [[ "$name" != $filter ]]; then continue; fi
    log=build/logs/$name.log
    start=$(date +%s)
    if make --no-print-directory -C "$dir" run $args </dev/null >"$log" 2>&1; then
      result_line PASS "$name" "($(($(date +%s) - start)) s)"
    else
      result_line FAIL "$name" "($(($(date +%s) - start)) s)"
    fi
  done <"$list"
}

# Start the longest lists first. A list gives its run time in the coverage
# build, four lists at a time on 8 cores, in a "# minutes N" line.
if [ -d "$target" ]; then
  lists=$(lists_longest_first "$target")
else
  lists=$target
fi

# Run as many lists at once as the machine has cores, but at most one for
# every 3 GB, because a top-level testbench build takes up to 3 GB. A caller
# that runs other work beside the tests can keep TEST_RESERVE_GB of memory
# for it, or set the count itself with TEST_JOBS.
jobs=$(list_jobs 3)
[ -n "${TEST_JOBS:-}" ] && jobs=$TEST_JOBS
results=$(mktemp)
running=0
for list in $lists; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_list "$list" | tee -a "$results" &
  running=$((running + 1))
done
wait

pass=$(grep -c "^PASS" "$results")
fail=$(grep -c "^FAIL" "$results")
skip=$(grep -c "^SKIP" "$results")
for name in $(grep "^FAIL" "$results" | cut -d' ' -f2 | tr -d :); do
  echo "--- tail of build/logs/$name.log"
  tail -n 20 "build/logs/$name.log"
done
times >"$results"
echo "run_tests: $(echo $lists | wc -w) lists, $jobs at a time, in $(($(date +%s) - begin)) s, processor time $(tail -n 1 "$results")"
rm -f "$results"
echo "$pass passed, $fail failed, $skip skipped"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
