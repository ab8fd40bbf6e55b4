#!/usr/bin/env bash
# Block layouts and routed checks
#
# Usage: scripts/run_pnr.sh [NAME ...]
#        scripts/run_pnr.sh MODULE large|small
#
# With no argument every block of syn/blocks.tsv is laid out in turn. A NAME
# picks rows of the list, and a MODULE and build lay out a module that the
# list does not hold, with its build parameters and nothing else.
set -uo pipefail

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
LIST="${ORB_BLOCKS:-$ROOT/syn/blocks.tsv}"
STDCELL_MODELS="$FLOW_HOME/platforms/asap7/verilog/stdcell"
MACRO_LIBS="$FLOW_HOME/platforms/asap7/lib/NLDM"
TIME_LIMIT="${ORB_PNR_TIME_LIMIT:-7200}"
MIN_FREE_GB="${ORB_PNR_MIN_FREE_GB:-5}"
export NUM_CORES="${NUM_CORES:-4}"

for tool in iverilog vvp python3 yosys verilator; do
  command -v "$tool" >/dev/null || { echo "run_pnr: FAIL: $tool is not on PATH" >&2; exit 1; }
done
[ -f "$LIST" ] || { echo "run_pnr: FAIL: no block list $LIST" >&2; exit 1; }

# Read the block list (name, module, build, file lists, parameters, RAM
# macros, cut, flow settings, reset check, netlist test)
declare -A ROW
NAMES=()
while IFS=$'\t' read -r name rest; do
  case "$name" in "" | "#"*) continue ;; esac
  fields=$(awk -F'\t' '{print NF}' <<<"$name"$'\t'"$rest")
  if [ "$fields" -ne 10 ]; then
    echo "run_pnr: FAIL: $LIST row $name has $fields fields, not 10" >&2
    exit 1
  fi
  [ -z "${ROW[$name]:-}" ] || { echo "run_pnr: FAIL: $LIST holds $name twice" >&2; exit 1; }
  ROW[$name]="$rest"
  NAMES+=("$name")
done <"$LIST"

value() {
  [ "$1" = "-" ] && echo "" || echo "$1"
}

# Wait for memory before a layout
wait_for_memory() {
  local available waited=0
  while true; do
    available=$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
    [ "$available" -ge "$MIN_FREE_GB" ] && return 0
    [ "$waited" -ge 3600 ] && return 1
    echo "run_pnr: $available GB available, waiting for $MIN_FREE_GB GB"
    sleep 60
    waited=$((waited + 60))
  done
}

# Leave reset from X in Icarus, with the RAM macros as black boxes whose read
# data is unknown
reset_check() {
  local work="$1" netlist="$2" module="$3" rams="$4" gate="$1/gate_reset" ram rc=1
  local macro_args=() macro_models=()
  mkdir -p "$gate"
  rm -f "$gate/run.log"
  for ram in $(value "$rams"); do
    macro_args+=(--macro "$MACRO_LIBS/$ram.lib")
    macro_models+=("$gate/$ram.v")
  done
  if python3 "$ROOT/syn/gate_reset_tb.py" "$netlist" "$module" "$gate/tb.v" \
    ${ORB_CONTROL_PATTERN:+--control "$ORB_CONTROL_PATTERN"} \
    ${ORB_ADVANCE_PATTERN+--advance "$ORB_ADVANCE_PATTERN"} "${macro_args[@]}" &&
    iverilog -g2012 -o "$gate/tb.vvp" "$gate/tb.v" "$netlist" "${macro_models[@]}" \
      "$STDCELL_MODELS"/*RVT*.v "$STDCELL_MODELS/empty.v" >"$gate/compile.log" 2>&1 &&
    timeout 1800 vvp -n "$gate/tb.vvp" >"$gate/run.log" 2>&1; then
    grep -q "^gate_reset: PASS" "$gate/run.log" && rc=0
  fi
  grep -E "^gate_reset: ([0-9]|driven|PASS|FAIL)" "$gate/run.log" 2>/dev/null
  grep "^gate_reset: cycle" "$gate/run.log" 2>/dev/null | head -n 40
  return $rc
}

# Run the reset check that the row's reset column asks for. Sets
# reset_result in the caller, and on a failure returns 1 with the reason in
# reset_reason.
reset_column() {
  local work="$1" netlist="$2" module="$3" rams="$4" reset="$5"
  reset_result="none"
  reset_reason=""
  case "$reset" in
    yes)
      reset_result="fail"
      reset_check "$work" "$netlist" "$module" "$rams" && reset_result="pass"
      [ "$reset_result" = "pass" ] || { reset_reason="reset from X"; return 1; }
      ;;
    no) ;;
    *)
      reset_reason="reset column '$reset'"
      return 1
      ;;
  esac
}

# Check reset from X on the synthesized netlist and stop before the layout
synth_only() {
  local name="$1" module="$2" build="$3" rams="$4" reset="$5" start="$6"
  local work="$ROOT/build/syn/$name" status="pass" reason="" reset_result="none" reset_reason=""
  if ! reset_column "$work" "$work/results/asap7/$name/base/1_2_yosys.v" "$module" "$rams" "$reset"; then
    status="fail"
    reason="$reset_reason on the synthesized netlist"
  fi
  RESET_RESULT="$reset_result" result_line "$name" "$build" "$status" "${reason:-synthesis only}" "$start"
  [ "$status" = "pass" ]
}

# Lay out one block and check it. Prints its result line last.
run_block() {
  local name="$1" module build lists params rams cut settings reset test
  IFS=$'\t' read -r module build lists params rams cut settings reset test <<<"${ROW[$name]}"
  local work="$ROOT/build/syn/$name"
  local results="$work/results/asap7/$name/base"
  local start rc=0 status="pass" reason="" reset_result="none" reset_reason="" test_result="none"
  start=$(date +%s)
  mkdir -p "$work"
  rm -f "$work/figures.json" "$work/result.txt"
  echo "run_pnr: $name ($module, $build build) at $(date -u +%H:%M:%S)"

  # Apply the flow settings of the row
  local setting
  for setting in $(value "$settings"); do
    case "$setting" in
      [A-Z]*=*) export "${setting?}" ;;
      *)
        result_line "$name" "$build" fail "bad flow setting '$setting'" "$start"
        return 1
        ;;
    esac
  done

  if [ -z "${ORB_PNR_CHECK_ONLY:-}" ]; then
    wait_for_memory || { result_line "$name" "$build" fail "no memory" "$start"; return 1; }

    # Synthesize and time before placement
    FILELISTS="$(value "$lists")" ORB_RAMS="$(value "$rams")" ORB_PARAMS="$(value "$params")" \
      ORB_CUT="$(value "$cut")" ORB_LABEL="$name" \
      "$ROOT/scripts/run_synth.sh" "$module" "$build" >"$work/run_synth.log" 2>&1 || rc=$?
    grep -E "^run_synth: (parameters|cut|[0-9]|.* cells,|FAIL|PASS)|^cut_block" "$work/run_synth.log"
    if [ "$rc" -eq 2 ]; then
      echo "run_pnr: $name misses setup before placement, laying it out to see whether repair closes it"
    elif [ "$rc" -ne 0 ]; then
      result_line "$name" "$build" fail "synthesis" "$start"
      return 1
    fi
    if [ -n "${ORB_PNR_SYNTH_ONLY:-}" ]; then
      synth_only "$name" "$module" "$build" "$rams" "$reset" "$start"
      return
    fi

    # Place and route
    # shellcheck source=/dev/null
    source "$work/flow.env"
    echo "run_pnr: layout started at $(date -u +%H:%M:%S), time limit $TIME_LIMIT s"
    rc=0
    (cd "$work" && timeout --kill-after=60 "$TIME_LIMIT" \
      make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$ROOT/syn/config.mk" finish) \
      >"$work/flow_pnr.log" 2>&1 || rc=$?
    if [ "$rc" -ne 0 ]; then
      tail -n 15 "$work/flow_pnr.log"
      [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ] && reason="layout time limit" || reason="layout"
      result_line "$name" "$build" fail "$reason" "$start"
      return 1
    fi
    echo "run_pnr: layout done at $(date -u +%H:%M:%S)"
  else
    # shellcheck source=/dev/null
    source "$work/flow.env" || { result_line "$name" "$build" fail "no layout" "$start"; return 1; }
  fi

  # Time the routed block at both corners with extracted parasitics
  (cd "$work" && timeout --kill-after=30 1800 make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$ROOT/syn/config.mk" run RUN_SCRIPT="$ROOT/syn/signoff.tcl" \
    RUN_LOG_NAME_STEM=signoff) >"$work/signoff.log" 2>&1 ||
    echo "run_pnr: routed timing of $name stopped, see $work/signoff.log"
  python3 "$ROOT/syn/check_block.py" "$work" "$name" --json "$work/figures.json" || status="fail"
  [ "$status" = "pass" ] || reason="routed checks"

  # Leave reset from X in Icarus
  if ! reset_column "$work" "$results/6_final.v" "$module" "$rams" "$reset"; then
    status="fail"
    reason="${reason:+$reason, }$reset_reason"
  fi

  # Run the unit test on the routed netlist
  if [ "$test" != "-" ]; then
    test_result="fail"
    if timeout 3600 "$ROOT/syn/netlist_test.sh" "$work" "$module" "$build" "$test" \
      >"$work/netlist_test.log" 2>&1; then
      test_result="pass"
    fi
    grep "^netlist_test:" "$work/netlist_test.log"
    [ "$test_result" = "pass" ] || { status="fail"; reason="${reason:+$reason, }netlist test"; }
  fi

  RESET_RESULT="$reset_result" TEST_RESULT="$test_result" result_line "$name" "$build" "$status" "$reason" "$start"
  [ "$status" = "pass" ]
}

# One line per block, kept in the work area for the summary
result_line() {
  local name="$1" build="$2" status="$3" reason="$4" start="$5" line
  local work="$ROOT/build/syn/$name"
  line=$(python3 - "$work/figures.json" <<EOF
import json, sys
try:
    f = json.load(open(sys.argv[1]))
except (OSError, ValueError):
    f = {}
def slack(corner, kind):
    pair = f.get("slack", {}).get(corner)
    return "-" if not pair else "%+.1f" % pair[kind]
print(" ".join([
    "cells %s" % f.get("cells", "-"),
    "area %s" % ("%.1f" % f["area"] if "area" in f else "-"),
    "util %s" % ("%.1f%%" % (100 * f["utilization"]) if "utilization" in f else "-"),
    "drv %s" % f.get("violations", "-"),
    "unrouted %s" % f.get("unrouted", "-"),
    "setup %s/%s" % (slack("WC", 0), slack("BC", 0)),
    "hold %s/%s" % (slack("WC", 1), slack("BC", 1)),
]))
EOF
)
  line="$name $build ${status^^} $line reset ${RESET_RESULT:-none} test ${TEST_RESULT:-none} time $(($(date +%s) - start)) s${reason:+ ($reason)}"
  echo "$line" >"$work/result.txt"
  echo "run_pnr: $line"
}

# Pick the rows
selected=()
if [ $# -eq 2 ] && [ -z "${ROW[$1]:-}" ] && [[ "$2" =~ ^(large|small)$ ]]; then
  ROW["$1_$2"]="$1"$'\t'"$2"$'\t-\t-\t-\t-\t-\tyes\t-'
  selected=("$1_$2")
elif [ $# -gt 0 ]; then
  for name in "$@"; do
    [ -n "${ROW[$name]:-}" ] || { echo "run_pnr: FAIL: $name is not in $LIST" >&2; exit 1; }
    selected+=("$name")
  done
else
  selected=("${NAMES[@]}")
fi

passed=0
failed=0
lines=()
for name in "${selected[@]}"; do
  if (run_block "$name"); then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  lines+=("$(cat "$ROOT/build/syn/$name/result.txt" 2>/dev/null || echo "$name FAIL (no result)")")
done

echo "run_pnr: summary"
printf '%s\n' "${lines[@]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
