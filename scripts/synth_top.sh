#!/usr/bin/env bash
# Bottom-up synthesis and timing of the build tops
set -uo pipefail

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
CACHE="$ROOT/build/syn/parts"
RAMS="fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64"
PART_TIME_LIMIT="${ORB_PART_TIME_LIMIT:-3600}"
STA_TIME_LIMIT="${ORB_STA_TIME_LIMIT:-3600}"
STA_MEMORY_WAIT="${ORB_STA_MEMORY_WAIT:-1800}"
JOBS="${ORB_SYNTH_JOBS:-2}"
ORB_SKIP_MODULES="${ORB_SKIP_MODULES:-none}"
MIN_FREE_GB="${ORB_MIN_FREE_GB:-5}"

# Modules mapped alone, once per parameter set. Everything else is flattened
# into the kept module above it.
KEEP="${ORB_KEEP_MODULES:-orb_macsec orb_etx orb_irx orb_key_store orb_install_engine orb_stats orb_regs
  orb_etx_input orb_etx_classifier orb_tx_sa orb_etx_framer orb_etx_scan orb_etx_expand orb_etx_pack orb_etx_tail
  orb_gcm_core orb_aes_farm orb_aes_data_pipe orb_ghash orb_ghash_align orb_gf128_mul_pipe
  orb_irx_input orb_irx_parser orb_irx_front_buf orb_irx_validator orb_irx_replay orb_irx_precheck
  orb_irx_walk orb_irx_verdict orb_irx_outbuf orb_irx_strip orb_regfile}"

export TMPDIR=/tmp ORB_ROOT="$ROOT" ORB_INCLUDE_DIR="$ROOT/rtl" ORB_RAMS="$RAMS" ORB_TOP_PARAMS=""
export SYNTH_HIERARCHICAL=0 NUM_CORES=1

log() { echo "synth_top: $*"; }
fail() {
  echo "synth_top: FAIL: $*" >&2
  return 1
}
flow() { make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$ROOT/syn/config.mk" "$@"; }

# Wait for memory before each heavy start
wait_for_memory() {
  while [ "$(free -g | awk '/^Mem:/ {print $7}')" -lt "$MIN_FREE_GB" ]; do
    sleep 60
  done
}

# Wait until NEED GB and one more are free for a heavy run, and give up
# after ORB_STA_MEMORY_WAIT seconds
wait_for_gb() {
  local need="$1" what="$2" waited=0
  while [ "$(free -g | awk '/^Mem:/ {print $7}')" -lt $((need + 1)) ]; do
    [ "$waited" -lt "$STA_MEMORY_WAIT" ] ||
      { fail "$what needs about $need GB, which was not free within $STA_MEMORY_WAIT s"; return 1; }
    sleep 60
    waited=$((waited + 60))
  done
}

# Report wall time and peak memory from /usr/bin/time -v
usage() {
  awk -F': ' '/Elapsed \(wall clock\)/ {wall = $2} /Maximum resident/ {mem = int($2 / 1024)}
    END {printf "%s wall, %d MB peak\n", wall, mem}' "$1"
}

# Expand a file list
expand_list() {
  local line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "" | "#"* | "//"* | +incdir+*) ;;
      "-f "*) expand_list "${line#-f }" ;;
      *) echo "$ROOT/$line" ;;
    esac
  done <"$ROOT/$1"
}

# Print a checkpoint without what depends on the rest of the design. The
# counters of automatic names are design-wide and also set the line order, so
# they are dropped and the lines sorted. Source locations go as well.
checkpoint_text() {
  LC_ALL=C grep -v -e '^autoidx' -e 'attribute \\src' "$1" |
    LC_ALL=C sed -E 's#/[^[:space:]$:]*/([[:alnum:]_.]+\.s?vh?:)#\1#g; s/\$[0-9]+/$/g' | LC_ALL=C sort
}

# Map one kept module through the flow's synthesis script. The netlist is kept
# under a hash of the module's checkpoint and the flow setup, so a module that
# has not changed is not mapped again. ORB_SYNTH_FRESH=1 maps every module.
map_part() {
  local checkpoint="$1" mapped="$2" name key dir results stat rc=0
  name="$(basename "$checkpoint" .il)"
  key=$( (checkpoint_text "$checkpoint"
    cat "$ROOT/syn/config.mk" "$FLOW_HOME/scripts/synth.tcl" "$FLOW_HOME/platforms/asap7/config.mk") |
    sha1sum | cut -c1-12)
  dir="$CACHE/$name-$key"
  results="$dir/results/asap7/$name/base"
  stat="$dir/reports/asap7/$name/base/synth_stat.txt"
  # Let one build map a module that both builds share while the other waits
  mkdir -p "$CACHE"
  exec 9>"$dir.lock"
  flock 9
  if [ "${ORB_SYNTH_FRESH:-0}" = 1 ] || [ ! -s "$dir/netlist.v" ]; then
    rm -rf "$dir"
    mkdir -p "$results"
    cp "$checkpoint" "$results/1_1_yosys_canonicalize.rtlil"
    wait_for_memory
    log "part $name started at $(date -u +%H:%M:%S)"
    (cd "$dir" && ORB_DESIGN="$name" ORB_NICKNAME="$name" WORK_HOME="$dir" ORB_VERILOG_FILES="$checkpoint" \
      /usr/bin/time -v -o "$dir/time.txt" timeout --kill-after=60 "$PART_TIME_LIMIT" \
      make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$ROOT/syn/config.mk" do-yosys) >"$dir/map.log" 2>&1 || rc=$?
    if [ "$rc" -ne 0 ]; then
      fail "part $name stopped with status $rc ($(usage "$dir/time.txt")), see $dir/map.log"
      return 1
    fi

    # Fail on latches and loops, which the flow only warns about
    if grep -q "^Latch inferred" "$dir/logs/asap7/$name/base/1_2_yosys.log" ||
      grep -qi "logic loop" "$dir/reports/asap7/$name/base/synth_check.txt"; then
      fail "part $name has a latch or a logic loop"
      return 1
    fi
    cp "$results/1_2_yosys.v" "$dir/netlist.v"
  fi
  ln -sf "$dir/netlist.v" "$mapped/$name.v"
  log "part $name $(awk '$NF == "cells" {print $1; exit}' "$stat") local cells ($(usage "$dir/time.txt"))"
}

# Time one module of the stitched netlist as a top
time_top() {
  local work="$1" design="$2" label="$3" report rc=0
  report="$work/timing_$label.rpt"

  # OpenSTA took about 3.2 kB per cell on the small AES farm and 2.8 kB on the
  # large top, so 2.9 kB is allowed above three million cells. Wait for that
  # much memory, and give up when it does not come.
  local need
  need=$(awk '{print int($2 * ($2 > 3000000 ? 2.9 : 3.2) / 1048576) + 1}' "$work/stat_$label.txt")
  wait_for_gb "$need" "OpenSTA on $label" || return 1
  log "$label: timing $design at the slow corner, about $need GB, started at $(date -u +%H:%M:%S)"
  ORB_LIBS="$LIBS" ORB_NETLIST="$work/netlist.v" ORB_DESIGN="$design" ORB_SDC="$ROOT/syn/constraint.sdc" \
    /usr/bin/time -v -o "$work/time_sta_$label.txt" timeout --kill-after=30 "$STA_TIME_LIMIT" \
    sta -no_splash -exit "$ROOT/syn/timing.tcl" >"$report" 2>&1 || rc=$?
  [ "$rc" -eq 0 ] || { fail "OpenSTA on $label stopped with status $rc ($(usage "$work/time_sta_$label.txt"))"; return 1; }
  for section in "worst setup path" "setup endpoints" "logic levels" "summary"; do
    grep -q "^section: $section" "$report" || { fail "$report lacks section '$section'"; return 1; }
  done
  ! grep -q "^Error" "$report" || { fail "OpenSTA reported an error in $report"; return 1; }

  # Gather the figures
  local setup hold levels start end cells flops macros
  setup=$(awk '/^worst slack max/ {print $NF; exit}' "$report")
  hold=$(awk '/^worst slack min/ {print $NF; exit}' "$report")
  levels=$(awk '/^logic levels/ {print $NF; exit}' "$report")
  start=$(awk '/^Startpoint:/ {print $2; exit}' "$report")
  end=$(awk '/^Endpoint:/ {print $2; exit}' "$report")
  read -r _ cells _ flops _ macros _ <"$work/stat_$label.txt"
  for value in "$setup" "$hold" "$levels" "$start" "$end" "$cells"; do
    [ -n "$value" ] || { fail "unparsed figure in $report or $work/stat_$label.txt"; return 1; }
  done
  [ "$cells" -gt 0 ] || { fail "no cells counted in $work/stat_$label.txt"; return 1; }
  echo "$label $design: $cells cells, $flops flip-flops, $macros macros, setup $setup ps ($levels levels, $start to $end), hold $hold ps, OpenSTA $(usage "$work/time_sta_$label.txt")" >"$work/result_$label.txt"
  log "$(cat "$work/result_$label.txt")"
}

# Count the cells, flip-flops and macros below each labelled module with the
# Yosys stat command. The module netlists are read one at a time, which keeps
# the parser's peak lower than a read of the stitched file. The selection
# (module %s) gives stat the module's own hierarchy, because this Yosys
# aborts when -top names a module that is not the root of the design.
count_cells() {
  local work="$1" build="$2" item label name libraries="" lib
  shift 2
  for lib in $LIBS; do
    libraries="$libraries -liberty $lib"
  done
  {
    for lib in $LIBS; do
      echo "read_liberty -lib $lib"
    done
    while read -r name _; do
      echo "read_verilog $work/mapped/$name.v"
    done <"$work/parts.txt"
    for item in "$@"; do
      echo "tee -q -o $work/stat_${build}_${item%%:*}.json stat -json -top ${item#*:}$libraries ${item#*:} %s"
    done
  } >"$work/stat.ys"

  # Yosys took about 42 bytes of memory for each byte of netlist read. Wait
  # for that much, and give up when it does not come.
  local need rc=0
  need=$(($(wc -c <"$work/netlist.v") * 45 / 1073741824 + 1))
  wait_for_gb "$need" "Yosys counting cells" || return 1
  log "cell count of $build, about $need GB, started at $(date -u +%H:%M:%S)"
  /usr/bin/time -v -o "$work/time_stat.txt" timeout --kill-after=30 "$STA_TIME_LIMIT" \
    yosys -q -l "$work/stat.log" -s "$work/stat.ys" >/dev/null 2>&1 || rc=$?
  [ "$rc" -eq 0 ] ||
    { fail "Yosys stopped with status $rc counting cells ($(usage "$work/time_stat.txt")), see $work/stat.log"; return 1; }
  log "cell count done ($(usage "$work/time_stat.txt"))"

  # Write one line of figures per module. The liberty reader logs ahead of
  # the statistics in each JSON file, so decoding starts at the first brace.
  for item in "$@"; do
    label="${build}_${item%%:*}"
    python3 - "$work/stat_$label.json" "${item#*:}" >"$work/stat_$label.txt" <<'EOF' ||
import json
import sys

text = open(sys.argv[1]).read()
design = json.JSONDecoder().raw_decode(text, text.index("{"))[0]["design"]
types = design["num_cells_by_type"]
flops = sum(count for cell, count in types.items() if cell.startswith("DFF"))
macros = sum(count for cell, count in types.items() if cell.startswith(("fakeram", "fakeregfile")))
print(f"{sys.argv[2]} {design['num_cells']} cells {flops} flip-flops {macros} macros {design['area']:.1f} area")
EOF
      { fail "no cell count of ${item#*:} in $work/stat_$label.json"; return 1; }
  done
}

run_build() {
  local build="$1" top work parts sources
  case "$build" in
    large) top=orb_macsec_400g ;;
    small) top=orb_macsec_100g ;;
    *) fail "build must be large or small, not '$build'"; return 1 ;;
  esac
  work="$ROOT/build/syn/top_$build"
  parts="$work/parts"
  rm -rf "$work"
  mkdir -p "$work/mapped"
  log "$top ($build build) in $work"

  # Elaborate with the native reader and split into kept modules
  sources="$(expand_list "rtl/$top.f" | awk '!seen[$0]++' | tr '\n' ' ')"
  wait_for_memory
  log "elaboration started at $(date -u +%H:%M:%S)"
  if ! (cd "$work" && ORB_DESIGN="$top" ORB_NICKNAME=elab WORK_HOME="$work/elab" ORB_VERILOG_FILES="$sources" \
    SYNTH_CANONICALIZE_TCL="$ROOT/syn/split.tcl" ORB_KEEP_MODULES="$(echo $KEEP)" ORB_PARTS_LIST="$work/parts.txt" \
    /usr/bin/time -v -o "$work/time_elab.txt" timeout 1800 \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$ROOT/syn/config.mk" SYNTH_HDL_FRONTEND= do-yosys-canonicalize) \
    >"$work/elab.log" 2>&1; then
    tail -n 20 "$work/elab.log" >&2
    fail "elaboration of $top failed"
    return 1
  fi
  [ -s "$work/parts.txt" ] || { fail "no list of kept modules from the elaboration"; return 1; }
  log "elaboration done, $(wc -l <"$work/parts.txt") kept modules ($(usage "$work/time_elab.txt"))"
  python3 "$ROOT/syn/split.py" "$work/elab/results/asap7/elab/base/1_1_yosys_canonicalize.rtlil" \
    "$work/parts.txt" "$parts" >"$work/split.log" || { fail "could not split $top"; return 1; }

  # Map the kept modules, largest first. Modules named in ORB_SKIP_MODULES
  # are left out, which leaves the top unstitched.
  export -f map_part checkpoint_text wait_for_memory usage log fail
  export ROOT CACHE PART_TIME_LIMIT MIN_FREE_GB
  ls -S "$parts"/*.il | grep -Ev "/(${ORB_SKIP_MODULES// /|})_[0-9a-f]{8}\.il$" |
    xargs -P "$JOBS" -I{} bash -c 'map_part "$1" "$2"' _ {} "$work/mapped" ||
    { fail "some modules of $top did not map"; return 1; }

  # Stitch the module netlists under the top
  local name
  : >"$work/netlist.v"
  while read -r name _; do
    [ -s "$work/mapped/$name.v" ] || { fail "no netlist of $name"; return 1; }
    cat "$work/mapped/$name.v" >>"$work/netlist.v"
  done <"$work/parts.txt"

  # Count the cells of the top and of the units timed alone
  LIBS="$(cd "$work" && ORB_DESIGN="$top" ORB_NICKNAME=elab WORK_HOME="$work/elab" \
    flow -s print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')"
  [ -n "$LIBS" ] || { fail "could not read the slow-corner libraries from the flow"; return 1; }
  local farm gcm_etx gcm_irx labels item
  farm=$(grep -o '^orb_aes_farm_[0-9a-f]*' "$work/parts.txt")
  gcm_etx=$(grep -ho '^ *orb_gcm_core_[0-9a-f]* u_gcm' "$work"/mapped/orb_etx_*.v | awk '{print $1}')
  gcm_irx=$(grep -ho '^ *orb_gcm_core_[0-9a-f]* u_gcm' "$work"/mapped/orb_irx_*.v | awk '{print $1}')
  labels="farm:$farm gcm_etx:$gcm_etx gcm_irx:$gcm_irx top:$top"
  count_cells "$work" "$build" $labels || return 1

  # Time the AES farm and the GCM cores alone, then the top whole
  local rc=0
  for item in $labels; do
    time_top "$work" "${item#*:}" "${build}_${item%%:*}" || rc=1
  done
  return $rc
}

rc=0
for build in ${@:-small large}; do
  run_build "$build" || rc=1
done

# Summarize
echo "synth_top: summary"
for build in ${@:-small large}; do
  for label in top farm gcm_etx gcm_irx; do
    result="$ROOT/build/syn/top_$build/result_${build}_$label.txt"
    if [ -s "$result" ]; then
      echo "synth_top: $(cat "$result")"
      setup=$(awk '{for (i = 1; i < NF; i++) if ($i == "setup") print $(i + 1)}' "$result")
      if ! awk -v slack="$setup" 'BEGIN {exit !(slack ~ /^-?[0-9.]+$/ && slack >= 0)}'; then
        echo "synth_top: FAIL: ${build}_$label misses 2,500 ps or has no setup figure"
        rc=1
      fi
    else
      echo "synth_top: FAIL: no result for ${build}_$label"
      rc=1
    fi
  done
done
[ "$rc" -eq 0 ] && echo "synth_top: PASS" || echo "synth_top: FAIL"
exit $rc
