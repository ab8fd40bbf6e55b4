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
    BUILD_PARAMS="NUM_SEG 8 MAX_SOF 2 NUM_SECY 64 NUM_RXSC 128 NUM_RULE 64 ENCRYPT 1"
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

# Keep the parameters the block declares
BLOCK_FILE="$(grep -l "^module $BLOCK\b" $SOURCES | head -1 || true)"
[ -n "$BLOCK_FILE" ] || fail "no source declares module $BLOCK"
TOP_PARAMS=""
set -- $BUILD_PARAMS
while [ $# -gt 1 ]; do
  if grep -Eq "parameter[^;,=]*\b$1\b" "$BLOCK_FILE"; then
    TOP_PARAMS="$TOP_PARAMS $1 $2"
  fi
  shift 2
done
TOP_PARAMS="${TOP_PARAMS# }"

NICKNAME="${BLOCK}_${BUILD}"
WORK="$ROOT/build/syn/$NICKNAME"
RESULTS="$WORK/results/asap7/$NICKNAME/base"
REPORTS="$WORK/reports/asap7/$NICKNAME/base"
LOGS="$WORK/logs/asap7/$NICKNAME/base"
mkdir -p "$WORK"

echo "run_synth: block $BLOCK, $BUILD build"
echo "run_synth: parameters: ${TOP_PARAMS:-none}"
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

# Record the flow environment for the layout run
for name in ORB_ROOT ORB_INCLUDE_DIR ORB_DESIGN ORB_NICKNAME ORB_VERILOG_FILES ORB_TOP_PARAMS ORB_RAMS \
  TMPDIR WORK_HOME NUM_CORES; do
  printf 'export %s=%q\n' "$name" "${!name}"
done >"$WORK/flow.env"

# Synthesize through the flow
echo "run_synth: flow synthesis started at $(date -u +%H:%M:%S)"
start=$(date +%s)
if ! (cd "$WORK" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$ROOT/syn/config.mk" synth) \
  >"$WORK/flow_synth.log" 2>&1; then
  tail -n 30 "$WORK/flow_synth.log" >&2
  fail "flow synthesis failed, see $WORK/flow_synth.log"
fi
echo "run_synth: flow synthesis done in $(($(date +%s) - start)) s"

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

# Summarize the cell count
cells=$(awk '/ cells$/ {print $1; exit}' "$STAT")
area=$(awk '/Chip area/ {print $NF; exit}' "$STAT")
[ -n "$cells" ] || fail "no cell count in $STAT"
[ -n "$area" ] || fail "no chip area in $STAT"
flops=$(awk '$NF ~ /^DFF/ {sum += $1} END {print sum + 0}' "$STAT")
echo "run_synth: $cells cells, $flops flip-flops, area $area um^2"

# List the RAM macros that the wrappers mapped to
for ram in ${ORB_RAMS:-}; do
  used=$(awk -v ram="$ram" '$NF == ram {print $1; exit}' "$STAT")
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
if ! ORB_LIBS="$LIBS" ORB_NETLIST="$NETLIST" ORB_SDC="$ROOT/syn/constraint.sdc" \
  sta -no_splash -exit "$ROOT/syn/timing.tcl" >"$TIMING" 2>&1; then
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
