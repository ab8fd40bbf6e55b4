#!/usr/bin/env bash
# Test lists in their coverage build, then the coverage and cover bin checks
set -u
ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
COV="$ROOT/build/cov"
# shellcheck source=scripts/lists.sh
source "$ROOT/scripts/lists.sh"
begin=$(date +%s)

fail() {
  echo "run_coverage: FAIL: $*"
  exit 1
}

real=$(command -v verilator) || fail "verilator is not on PATH"
command -v rsync >/dev/null || fail "rsync is not on PATH"
# Run the lists given and keep the data of the others, or start clean with
# every list but long.list, longest first by its "# minutes" line
if [ $# -gt 0 ]; then
  lists="$*"
else
  lists=$(lists_longest_first "$ROOT/dv/lists")
  rm -rf "$COV"
fi
for list in $lists; do
  [ -f "$list" ] || fail "no list $list"
done

# Take one list per core, but at most one per 5 GB, because a top-level
# testbench build with coverage takes about 4 GB. A caller that runs other
# work beside the lists can keep TEST_RESERVE_GB of memory for it.
[ -n "${COV_JOBS:-}" ] || COV_JOBS=$(list_jobs 5)
case "$COV_JOBS" in '' | *[!0-9]* | 0) fail "COV_JOBS must be a positive number" ;; esac

# Split the generated functions, because the coverage counters leave
# functions of tens of thousands of lines that take the compiler an hour
mkdir -p "$COV/bin" "$COV/data" "$COV/logs"
printf '#!/bin/sh\nexec %s --coverage-line --output-split 4000 --output-split-cfuncs 1000 "$@"\n' \
  "$real" >"$COV/bin/verilator.$$"
chmod +x "$COV/bin/verilator.$$"
mv "$COV/bin/verilator.$$" "$COV/bin/verilator"

# Tests that simulate no RTL leave no coverage file
declare -A no_rtl
while IFS=$'\t' read -r test reason; do
  case "$test" in '' | '#'*) continue ;; esac
  no_rtl[$test]=$reason
done <"$ROOT/dv/coverage/no_rtl.tsv"

# Run one list in its own tree
run_list() {
  local list=$1 name tree data test dir args status count file start seconds
  name=$(basename "$list" .list)
  tree="$COV/tree/$name"
  data="$COV/data/$name"
  rm -rf "$tree" "$data"
  mkdir -p "$tree" "$data" "$COV/logs/$name"
  rsync -a --exclude /build --exclude /.git "$ROOT/" "$tree/"
  echo "start $name $(date -u +%H:%M:%S)"
  while read -r test dir args; do
    case "$test" in '' | '#'*) continue ;; esac
    touch "$tree/.mark"
    sleep 1
    start=$(date +%s)
    if (cd "$tree" && PATH="$COV/bin:$PATH" make --no-print-directory -C "$dir" run $args) \
      </dev/null >"$COV/logs/$name/$test.log" 2>&1; then
      status=PASS
    else
      status=FAIL
    fi
    seconds=$(($(date +%s) - start))

    # Tests that simulate no RTL still run, but leave no coverage data
    if [ -n "${no_rtl[$test]+set}" ]; then
      if [ "$status" = PASS ]; then
        result_line PASS "$test" "(no RTL, $seconds s)"
      else
        result_line FAIL "$test" "(log build/cov/logs/$name/$test.log, $seconds s)"
      fi
      continue
    fi

    # Copy the coverage files the test wrote
    count=0
    while read -r file; do
      head -c 40 "$file" | grep -q "SystemC::Coverage" || continue
      cp "$file" "$data/$test.$count.dat"
      count=$((count + 1))
    done < <(find "$tree" -name "*.dat" -newer "$tree/.mark")
    printf '%s\t%s\n' "$test" "$args" >"$data/$test.args"
    if [ "$status" = PASS ] && [ "$count" -eq 0 ]; then
      echo "FAIL $test: no coverage file ($seconds s)"
    elif [ "$status" = FAIL ]; then
      result_line FAIL "$test" "(log build/cov/logs/$name/$test.log, $count coverage files, $seconds s)"
    else
      result_line PASS "$test" "($count coverage files, $seconds s)"
    fi
  done <"$list"
  # The list's objects and precompiled headers take most of its tree and
  # are not read again; the coverage files stay for the cover bins
  find "$tree/build" \( -name "*.o" -o -name "*.gch" -o -name "*.a" \) -type f -delete 2>/dev/null
  echo "done $name $(date -u +%H:%M:%S), tree $(du -sm "$tree" | cut -f1) MB"
}

# Run the lists, at most COV_JOBS at once
echo "run_coverage: $(echo $lists | wc -w) lists, $COV_JOBS at once"
results=$(mktemp)
running=0
for list in $lists; do
  if [ "$running" -ge "$COV_JOBS" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_list "$list" | tee -a "$results" &
  running=$((running + 1))
done
wait

failed=$(grep -c "^FAIL" "$results")
passed=$(grep -c "^PASS" "$results")
skipped=$(grep -c "^SKIP" "$results")
for test in $(grep "^FAIL" "$results" | cut -d' ' -f2 | tr -d :); do
  log=$(find "$COV/logs" -name "$test.log" | head -n 1)
  [ -n "$log" ] || continue
  echo "--- tail of ${log#$ROOT/}"
  tail -n 20 "$log"
done
rm -f "$results"
echo "run_coverage: $passed tests passed, $failed failed, $skipped skipped"

# Lines and branches of every unit against the target, and the waivers
if python3 "$ROOT/scripts/coverage_report.py" "$COV/data" "$ROOT/dv/coverage/waivers.tsv" "$COV/report.txt"; then
  echo "PASS coverage-report (build/cov/report.txt)"
  passed=$((passed + 1))
else
  echo "FAIL coverage-report (build/cov/report.txt)"
  failed=$((failed + 1))
fi

# Cover bins of the top-level runs, which leave their data in the build
# folders of each list's tree. The bins of the channelized mode count only
# from the runs of tb_chan.list (tb_400g_chan, tb_400g_pair_chan).
python3 "$ROOT/dv/tb/orb_cover_report.py" --ruled-out "$ROOT/dv/tb/cover_ruled_out.tsv" \
  "$COV"/tree/*/build/tb/tb_*/coverage_*.dat >"$COV/cover.txt" 2>&1
status=$?
cat "$COV/cover.txt"
if [ "$status" -eq 0 ]; then
  echo "PASS cover-bins (build/cov/cover.txt)"
  passed=$((passed + 1))
else
  echo "FAIL cover-bins (build/cov/cover.txt)"
  failed=$((failed + 1))
fi

times >"$COV/times.txt"
echo "run_coverage: $(echo $lists | wc -w) lists, $COV_JOBS at once, in $(($(date +%s) - begin)) s, processor time $(tail -n 1 "$COV/times.txt")"
echo "$passed passed, $failed failed, $skipped skipped"
[ "$failed" -eq 0 ]
