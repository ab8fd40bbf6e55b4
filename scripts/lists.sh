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
