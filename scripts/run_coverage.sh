#!/usr/bin/env bash
# Line and branch coverage of the test lists
#
# Every list runs in its own copy of the tree, with Verilator given
# --coverage-line, and each coverage file a test leaves is kept under
# build/cov/data with the name of the test.
set -u
ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
COV="$ROOT/build/cov"

fail() {
  echo "run_coverage: FAIL: $*"
  exit 1
}

real=$(command -v verilator) || fail "verilator is not on PATH"
command -v rsync >/dev/null || fail "rsync is not on PATH"
if [ $# -gt 0 ]; then
  lists="$*"
else
  lists=$(ls "$ROOT"/dv/lists/*.list | grep -v "/long.list$")
fi

# Start from a clean area
rm -rf "$COV"
mkdir -p "$COV/bin" "$COV/data" "$COV/logs"
printf '#!/bin/sh\nexec %s --coverage-line "$@"\n' "$real" >"$COV/bin/verilator"
chmod +x "$COV/bin/verilator"

# Run one list in its own tree
run_list() {
  local list=$1 name tree test dir args status count file
  name=$(basename "$list" .list)
  tree="$COV/tree/$name"
  mkdir -p "$tree"
  rsync -a --exclude /build --exclude /.git "$ROOT/" "$tree/"
  while read -r test dir args; do
    case "$test" in '' | '#'*) continue ;; esac
    touch "$tree/.mark"
    sleep 1
    if (cd "$tree" && PATH="$COV/bin:$PATH" make --no-print-directory -C "$dir" run $args) \
      >"$COV/logs/$test.log" 2>&1; then
      status=PASS
    else
      status=FAIL
    fi

    # Keep the coverage files the test wrote
    count=0
    while read -r file; do
      head -c 40 "$file" | grep -q "SystemC::Coverage" || continue
      mv "$file" "$COV/data/$test.$count.dat"
      count=$((count + 1))
    done < <(find "$tree" -name "*.dat" -newer "$tree/.mark")
    printf '%s\t%s\n' "$test" "$args" >"$COV/data/$test.args"
    echo "$status $test ($count coverage files)"
  done <"$list"
}

for list in $lists; do
  [ -f "$list" ] || fail "no list $list"
  run_list "$list" &
done
wait

python3 "$ROOT/scripts/coverage_report.py" "$COV/data" "$ROOT/dv/coverage/waivers.tsv"
