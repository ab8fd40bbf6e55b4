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
STA_MAX_GB="${ORB_STA_MAX_GB:-$(($(free -g | awk '/^Mem:/ {print $2}') - 4))}"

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

# Estimate the memory in GB of OpenSTA on a labelled module. It took about
# 3.2 kB per cell on the small AES farm and 2.8 kB on the large top, so 2.9 kB
# is allowed above three million cells. A small unit still reads the whole
# netlist, which took 1.8 to 2.1 GB for the 680 MB large netlist, so 3 bytes
# per netlist byte is the least allowed.
sta_need() {
  awk -v bytes="$(wc -c <"$1/netlist.v")" 'NR == 1 && $2 ~ /^[0-9]+$/ {
      need = $2 * ($2 > 3000000 ? 2.9 : 3.2) * 1024
      if (need < bytes * 3) need = bytes * 3
      print int(need / 1073741824) + 1
      found = 1
    }
    END {exit !found}' "$1/stat_$2.txt" 2>/dev/null
}

# Time one module of the stitched netlist as a top
time_top() {
  local work="$1" design="$2" label="$3" note="${4:-}" report rc=0
  report="$work/timing_$label.rpt"

  # Wait for the memory OpenSTA needs, and give up when it does not come
  local need
  need=$(sta_need "$work" "$label") || { fail "no cell count for $label"; return 1; }
  [ "$need" -le "$STA_MAX_GB" ] ||
    { fail "OpenSTA on $label needs about $need GB, more than the $STA_MAX_GB GB allowed (ORB_STA_MAX_GB)"; return 1; }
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
  echo "$label $design: $cells cells, $flops flip-flops, $macros macros, setup $setup ps ($levels levels, $start to $end), hold $hold ps, OpenSTA $(usage "$work/time_sta_$label.txt")$note" >"$work/result_$label.txt"
  log "$(cat "$work/result_$label.txt")"
}

# Count the cells, flip-flops, macros and area below each labelled module.
# syn/count_cells.py reads each module netlist once and keeps only counts, so
# its memory does not grow with the netlist.
count_cells() {
  local work="$1" build="$2" rc=0
  shift 2
  log "cell count of $build started at $(date -u +%H:%M:%S)"
  # shellcheck disable=SC2046
  /usr/bin/time -v -o "$work/time_stat.txt" python3 "$ROOT/syn/count_cells.py" \
    --netlists $(awk -v dir="$work/mapped" '{print dir "/" $1 ".v"}' "$work/parts.txt") \
    --liberty $LIBS --output "$work/stat_${build}_{label}.txt" "$@" >"$work/stat.log" 2>&1 || rc=$?
  [ "$rc" -eq 0 ] || { fail "cell count stopped with status $rc, see $work/stat.log"; return 1; }
  log "cell count done ($(usage "$work/time_stat.txt"))"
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
  local gcm_etx gcm_irx farm_etx farm_irx labels item
  gcm_etx=$(grep -ho '^ *orb_gcm_core_[0-9a-f]* u_gcm' "$work"/mapped/orb_etx_*.v | awk '{print $1}')
  gcm_irx=$(grep -ho '^ *orb_gcm_core_[0-9a-f]* u_gcm' "$work"/mapped/orb_irx_*.v | awk '{print $1}')
  farm_etx=$(awk '$2 == "u_farm" && $3 == "(" {print $1; exit}' "$work/mapped/$gcm_etx.v" 2>/dev/null)
  farm_irx=$(awk '$2 == "u_farm" && $3 == "(" {print $1; exit}' "$work/mapped/$gcm_irx.v" 2>/dev/null)
  for item in "$gcm_etx" "$gcm_irx" "$farm_etx" "$farm_irx"; do
    [[ "$item" =~ ^orb_[a-z0-9_]+$ ]] || { fail "could not find the GCM cores and AES farms of $top"; return 1; }
  done
  labels="gcm_etx:$gcm_etx gcm_irx:$gcm_irx farm_etx:$farm_etx"
  [ "$farm_irx" = "$farm_etx" ] || labels="$labels farm_irx:$farm_irx"

  # List the units directly under u_macsec
  local core units
  core=$(awk '$2 == "u_macsec" && $3 == "(" {print $1; exit}' "$work/mapped/$top.v")
  [ -n "$core" ] || { fail "no u_macsec instance in $top"; return 1; }
  units=$(awk 'NR == FNR {kept[$1] = 1; next}
    /^  [^ ]+ [^ ]+ \($/ && ($1 in kept) {sub(/^\\/, "", $2); print $2 ":" $1}' \
    "$work/parts.txt" "$work/mapped/$core.v" | tr '\n' ' ')
  [ -n "$units" ] || { fail "no kept units under u_macsec in $core"; return 1; }
  count_cells "$work" "$build" $labels "top:$top" $units || return 1

  # Time the top whole when OpenSTA fits, else through its units
  local need
  need=$(sta_need "$work" "${build}_top") || { fail "no cell count of $top"; return 1; }
  if [ "$need" -le "$STA_MAX_GB" ]; then
    labels="$labels top:$top"
  else
    local inside outside
    inside=$(for item in $units; do cat "$work/stat_${build}_${item%%:*}.txt"; done | awk '{sum += $2} END {print sum}')
    outside=$(($(awk '{print $2; exit}' "$work/stat_${build}_top.txt") - inside))
    echo "$top was NOT timed whole: OpenSTA would need about $need GB, more than the $STA_MAX_GB GB allowed" \
      "(ORB_STA_MAX_GB). Each unit under u_macsec ($(echo $units | sed 's/:[^ ]*//g')) is timed alone instead," \
      "so paths between these units through $core, and the $outside cells outside them, are NOT timed." \
      >"$work/split_$build.txt"
    log "$(cat "$work/split_$build.txt")"
    labels="$labels $units"
  fi

  for item in $labels; do
    printf '%s ' "${item%%:*}"
  done >"$work/labels_$build.txt"

  # Time one module at a time
  local rc=0 note
  for item in $labels; do
    note=""
    case " $units " in
      *" $item "*) [ -s "$work/split_$build.txt" ] && note="; unit alone, $top NOT timed whole, paths through $core NOT timed" ;;
    esac
    time_top "$work" "${item#*:}" "${build}_${item%%:*}" "$note" || rc=1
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
  work="$ROOT/build/syn/top_$build"
  labels="$(cat "$work/labels_$build.txt" 2>/dev/null)"
  if [ -z "$labels" ]; then
    echo "synth_top: FAIL: no list of tops to time for $build"
    rc=1
  fi
  if [ -s "$work/split_$build.txt" ]; then
    echo "synth_top: NOTE: $(cat "$work/split_$build.txt")"
  fi
  for label in $labels; do
    result="$work/result_${build}_$label.txt"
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
