# Shared by the scripts that run the test lists

# Print the lists of a folder but long.list, longest first by the
# "# minutes N" line of each list, and a list without one last
lists_longest_first() {
  local folder=$1 list minutes
  for list in "$folder"/*.list; do
    [ "$list" = "$folder/long.list" ] && continue
    minutes=$(sed -n 's/^# minutes \([0-9]*\).*/\1/p' "$list" | head -n 1)
    echo "${minutes:-0} $list"
  done | sort -k1,1nr -k2 | cut -d' ' -f2
}

# Print how many lists may run at once: one per core, but at most one per
# GB_PER_LIST of memory, after TEST_RESERVE_GB is kept for other work
list_jobs() {
  local per_list=$1 jobs memory
  jobs=$(nproc 2>/dev/null || echo 2)
  memory=$(awk -v reserve="${TEST_RESERVE_GB:-0}" -v per="$per_list" \
    '/^MemTotal/ {print int(($2 - reserve * 1048576) / (per * 1048576))}' /proc/meminfo 2>/dev/null || echo 1)
  [ "$memory" -ge 1 ] || memory=1
  [ "$memory" -lt "$jobs" ] && jobs=$memory
  echo "$jobs"
}

# Print the reason a test is listed in dv/lists/known_failures.tsv, or
# nothing. A listed test still runs, and its failure is counted as skipped.
known_failure() {
  local file
  file="$(dirname "${BASH_SOURCE[0]}")/../dv/lists/known_failures.tsv"
  [ -f "$file" ] || return 0
  awk -F '\t' -v name="$1" '$1 == name {print $2}' "$file"
}

# Print the result line of a test, taking its known failure into account
result_line() {
  local status=$1 name=$2 detail=$3 reason
  reason=$(known_failure "$name")
  if [ -z "$reason" ]; then
    echo "$status $name $detail"
  elif [ "$status" = FAIL ]; then
    echo "SKIP $name: fails as known ($reason) $detail"
  else
    echo "FAIL $name: passes, but dv/lists/known_failures.tsv lists it $detail"
  fi
}
