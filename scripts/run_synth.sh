#!/usr/bin/env bash
# Block synthesis and slow-corner timing
set -euo pipefail

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
BLOCK="${1:-orb_gcm_core}"
BUILD="${2:-large}"

fail() {
  echo "run_synth: FAIL: $*" >&2
  exit 1
}

# Check the tools
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$FLOW_HOME/Makefile" ] || fail "no flow Makefile in $FLOW_HOME"
for tool in yosys openroad sta make; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done

# Pick the build parameters
case "$BUILD" in
  large)
    TOP_LIST="rtl/orb_macsec_400g.f"
    BUILD_PARAMS="NUM_SEG 8 MAX_SOF 2 NUM_SECY 64 NUM_RXSC 128 NUM_RULE 64 ENCRYPT 1 NUM_CHAN 4"
    ;;
  small)
    TOP_LIST="rtl/orb_macsec_100g.f"
    BUILD_PARAMS="NUM_SEG 2 MAX_SOF 1 NUM_SECY 16 NUM_RXSC 32 NUM_RULE 16 ENCRYPT 1"
    ;;
  *) fail "build must be large or small, not '$BUILD'" ;;
esac
FILELISTS="${FILELISTS:-$TOP_LIST}"

# Expand the file lists
expand_list() {
  local list="$1" line
  [ -f "$ROOT/$list" ] || fail "missing file list $list"
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "" | "#"* | "//"* | +incdir+*) ;;
      "-f "*) expand_list "${line#-f }" ;;
      *)
        [ -f "$ROOT/$line" ] || fail "$list names a missing file $line"
        echo "$ROOT/$line"
        ;;
    esac
  done <"$ROOT/$list"
}
SOURCES=""
for list in $FILELISTS; do
  SOURCES="$SOURCES $(expand_list "$list" | tr '\n' ' ')"
done
SOURCES="$(echo "$SOURCES" | tr ' ' '\n' | awk 'NF && !seen[$0]++' | tr '\n' ' ')"

# Keep the parameters the block declares, then apply ORB_PARAMS (NAME=VALUE)
BLOCK_FILE="$(grep -l "^module $BLOCK\b" $SOURCES | head -1 || true)"
[ -n "$BLOCK_FILE" ] || fail "no source declares module $BLOCK"
for setting in ${ORB_PARAMS:-}; do
  case "$setting" in
    [A-Z]*=*) ;;
    *) fail "ORB_PARAMS takes NAME=VALUE, not '$setting'" ;;
  esac
  grep -Eq "parameter[^;,=]*\b${setting%%=*}\b" "$BLOCK_FILE" ||
    fail "$BLOCK declares no parameter ${setting%%=*}"
done
TOP_PARAMS=""
set -- $BUILD_PARAMS
while [ $# -gt 1 ]; do
  if grep -Eq "parameter[^;,=]*\b$1\b" "$BLOCK_FILE" && ! [[ " ${ORB_PARAMS:-} " == *" $1="* ]]; then
    TOP_PARAMS="$TOP_PARAMS $1 $2"
  fi
  shift 2
done
for setting in ${ORB_PARAMS:-}; do
  TOP_PARAMS="$TOP_PARAMS ${setting%%=*} ${setting#*=}"
done
TOP_PARAMS="${TOP_PARAMS# }"

NICKNAME="${ORB_LABEL:-${BLOCK}_${BUILD}}"
WORK="$ROOT/build/syn/$NICKNAME"
RESULTS="$WORK/results/asap7/$NICKNAME/base"
REPORTS="$WORK/reports/asap7/$NICKNAME/base"
LOGS="$WORK/logs/asap7/$NICKNAME/base"
mkdir -p "$WORK"

echo "run_synth: block $BLOCK, $BUILD build"
echo "run_synth: parameters: ${TOP_PARAMS:-none}"
[ -z "${ORB_CUT:-}" ] || echo "run_synth: cut out: $ORB_CUT"
echo "run_synth: $(echo $SOURCES | wc -w) source files from $FILELISTS"
echo "run_synth: work area $WORK"

# Start from a clean work area
rm -rf "$WORK/results" "$WORK/reports" "$WORK/logs" "$WORK/objects"

# Snapshot the sources so that later edits to the tree cannot reach the layout
mkdir -p "$WORK/src"
rm -f "$WORK/src"/*
cp $SOURCES "$ROOT"/rtl/*.vh "$WORK/src/"
SNAPSHOT=""
for source in $SOURCES; do
  SNAPSHOT="$SNAPSHOT $WORK/src/$(basename "$source")"
done

# Cut the listed submodules out of the block for a layout of the rest
if [ -n "${ORB_CUT:-}" ]; then
  "$ROOT/syn/cut_block.sh" "$WORK/cut" "$BLOCK" "$TOP_PARAMS" "$ORB_CUT" $SNAPSHOT ||
    fail "cannot cut $ORB_CUT out of $BLOCK"
  SNAPSHOT="$WORK/cut/$BLOCK.v"
  TOP_PARAMS=""
fi

export ORB_ROOT="$ROOT"
export ORB_INCLUDE_DIR="$WORK/src"
export ORB_DESIGN="$BLOCK"
export ORB_NICKNAME="$NICKNAME"
export ORB_VERILOG_FILES="${SNAPSHOT# }"
export ORB_TOP_PARAMS="$TOP_PARAMS"
export ORB_RAMS="${ORB_RAMS:-}"
export TMPDIR=/tmp
export WORK_HOME="$WORK"
NUM_CORES="${NUM_CORES:-$(nproc)}"
export NUM_CORES
SYNTH_HIERARCHICAL="${SYNTH_HIERARCHICAL:-0}"
export SYNTH_HIERARCHICAL
if [ -n "${SYNTH_MINIMUM_KEEP_SIZE:-}" ]; then
  export SYNTH_MINIMUM_KEEP_SIZE
fi
TIME_LIMIT="${ORB_SYNTH_TIME_LIMIT:-4500}"
case "$SYNTH_HIERARCHICAL" in
  0) echo "run_synth: flat synthesis" ;;
  1) echo "run_synth: hierarchical synthesis, keeping modules above ${SYNTH_MINIMUM_KEEP_SIZE:-1000} gate equivalents" ;;
  *) fail "SYNTH_HIERARCHICAL must be 0 or 1, not '$SYNTH_HIERARCHICAL'" ;;
esac
echo "run_synth: time limit $TIME_LIMIT s"

# Record the flow environment for the layout run
for name in ORB_ROOT ORB_INCLUDE_DIR ORB_DESIGN ORB_NICKNAME ORB_VERILOG_FILES ORB_TOP_PARAMS ORB_RAMS \
  TMPDIR WORK_HOME NUM_CORES SYNTH_HIERARCHICAL ${SYNTH_MINIMUM_KEEP_SIZE:+SYNTH_MINIMUM_KEEP_SIZE}; do
  printf 'export %s=%q\n' "$name" "${!name}"
done >"$WORK/flow.env"

# Synthesize through the flow
echo "run_synth: flow synthesis started at $(date -u +%H:%M:%S)"
start=$(date +%s)
rc=0
(cd "$WORK" && timeout --kill-after=60 "$TIME_LIMIT" \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$ROOT/syn/config.mk" synth) \
  >"$WORK/flow_synth.log" 2>&1 || rc=$?
elapsed=$(($(date +%s) - start))
if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
  echo "run_synth: FAIL: flow synthesis stopped at the time limit after $elapsed s" >&2
  exit 3
elif [ "$rc" -ne 0 ]; then
  tail -n 30 "$WORK/flow_synth.log" >&2
  fail "flow synthesis failed after $elapsed s, see $WORK/flow_synth.log"
fi
echo "run_synth: flow synthesis done in $elapsed s"
peak=$(grep -ho "MEM: [0-9.]* MB peak" "$LOGS"/1_*.log 2>/dev/null | awk '$2 > max {max = $2} END {print max + 0}')
echo "run_synth: yosys peak memory $peak MB"

NETLIST="$RESULTS/1_2_yosys.v"
STAT="$REPORTS/synth_stat.txt"
[ -s "$NETLIST" ] || fail "no netlist at $NETLIST"
[ -s "$STAT" ] || fail "no synthesis statistics at $STAT"

# Fail on latches and loops, which the flow only warns about
latches=$(cat "$LOGS"/1_*.log | grep -c "^Latch inferred" || true)
[ "$latches" -eq 0 ] || fail "synthesis inferred $latches latches"
[ -s "$REPORTS/synth_check.txt" ] || fail "no synthesis check report"
loops=$(grep -ci "logic loop" "$REPORTS/synth_check.txt" || true)
[ "$loops" -eq 0 ] || fail "synthesis check found $loops logic loops"

# Take the counts of the whole design. A hierarchical netlist has one
# statistics block per module, so only the hierarchy total counts there.
modules=$(grep -c "^module " "$NETLIST" || true)
if [ "$modules" -gt 1 ]; then
  grep -q "^=== design hierarchy ===" "$STAT" || fail "$modules modules but no hierarchy total in $STAT"
  TOTALS="$WORK/synth_stat_total.txt"
  awk '/^=== design hierarchy ===/ {on = 1} on' "$STAT" |
    awk '/Count including submodules/ {block++} block == 2' >"$TOTALS"
  [ -s "$TOTALS" ] || fail "cannot read the hierarchy total in $STAT"
  area=$(awk '/Chip area for top module/ {print $NF; exit}' "$TOTALS")
  echo "run_synth: hierarchical netlist of $modules modules"
else
  TOTALS="$STAT"
  area=$(awk '/Chip area/ {print $NF; exit}' "$TOTALS")
fi
cells=$(awk '$NF == "cells" {print $1; exit}' "$TOTALS")
[ -n "$cells" ] || fail "no cell count in $STAT"
[ -n "$area" ] || fail "no chip area in $STAT"
flops=$(awk '$NF ~ /^DFF/ {sum += $1} END {print sum + 0}' "$TOTALS")
echo "run_synth: $cells cells, $flops flip-flops, area $area um^2"

# List the RAM macros that the wrappers mapped to
for ram in ${ORB_RAMS:-}; do
  used=$(awk -v ram="$ram" '$NF == ram {print $1; exit}' "$TOTALS")
  echo "run_synth: macro $ram, ${used:-0} instances"
done

# Time at the slow corner
echo "run_synth: timing at the slow corner"
TIMING="$WORK/timing_wc.rpt"
LIBS=""
for lib in $(cd "$WORK" && make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$ROOT/syn/config.mk" \
  print-WC_LIB_FILES 2>/dev/null | sed -n "s/^WC_LIB_FILES: //p"); do
  LIBS="$LIBS $lib"
done
[ -n "$LIBS" ] || fail "could not read the slow-corner libraries from the flow"
remaining=$((TIME_LIMIT - elapsed))
[ "$remaining" -gt 60 ] || remaining=60
rc=0
ORB_LIBS="$LIBS" ORB_NETLIST="$NETLIST" ORB_SDC="$ROOT/syn/constraint.sdc" \
  timeout --kill-after=30 "$remaining" sta -no_splash -exit "$ROOT/syn/timing.tcl" >"$TIMING" 2>&1 || rc=$?
if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
  echo "run_synth: FAIL: OpenSTA stopped at the time limit after $(($(date +%s) - start)) s" >&2
  exit 3
elif [ "$rc" -ne 0 ]; then
  tail -n 30 "$TIMING" >&2
  fail "OpenSTA failed, see $TIMING"
fi

# Check every report section
for section in "worst setup path" "setup endpoints" "logic levels" "summary"; do
  grep -q "^section: $section" "$TIMING" || fail "timing report lacks section '$section'"
done
grep -q "^Error" "$TIMING" && fail "OpenSTA reported an error, see $TIMING"
wns=$(awk '/^wns/ {print $NF; exit}' "$TIMING")
worst=$(awk '/^worst slack max/ {print $NF; exit}' "$TIMING")
[ -n "$wns" ] && [ -n "$worst" ] || fail "no slack figures in $TIMING"

sed -n '/^section: worst setup path/,/^section: setup endpoints/p' "$TIMING" | sed '$d'
sed -n '/^section: logic levels/,/^section: summary/p' "$TIMING" | sed '$d'
echo "run_synth: $BLOCK ($BUILD) $cells cells, $flops flip-flops, worst setup slack $worst ps, wns $wns ps"
echo "run_synth: report in $TIMING"

# Fail on a setup violation
if awk -v slack="$worst" 'BEGIN {exit !(slack < 0)}'; then
  echo "run_synth: FAIL: negative setup slack at the slow corner"
  exit 2
fi
echo "run_synth: PASS"
