#!/usr/bin/env bash
# Unit test on a routed netlist
#
# Usage: syn/netlist_test.sh WORK MODULE BUILD TEST [NETLIST]
#
# Yosys reads the cell functions of the ASAP7 libraries (flip-flops included)
# and writes the routed netlist of WORK as a flat model of plain logic. The
# unit testbench TEST is then built with the model in place of the module's
# RTL and run. Given a NETLIST, such as the stitched netlist of a build top,
# the test runs on it instead, and WORK holds the output and, where it has a
# flow.env, the parameters.
set -euo pipefail

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
mkdir -p "$1"
work="$(cd "$1" && pwd)"
module="$2"
build="$3"
test="$4"
netlist="${5:+$(realpath "$5")}"

fail() {
  echo "netlist_test: FAIL: $*"
  exit 1
}

if [ -z "$netlist" ] || [ -f "$work/flow.env" ]; then
  # shellcheck source=/dev/null
  source "$work/flow.env"
  netlist="${netlist:-$work/results/asap7/$ORB_NICKNAME/base/6_final.v}"
else
  # Take the macros from the netlist and the parameters from the RTL defaults
  export ORB_ROOT="$ROOT" ORB_INCLUDE_DIR="$ROOT/rtl" ORB_TOP_PARAMS=""
  ORB_RAMS=$(grep -oE "^\s*(fakeram|fakeregfile)\w*\s" "$netlist" | sort -u | tr -d ' ' | tr '\n' ' ' || true)
  export ORB_RAMS
fi
[ -s "$netlist" ] || fail "no netlist at $netlist"
echo "netlist_test: $module from $netlist${ORB_RAMS:+, macros $ORB_RAMS}"
case "$build" in
  small | large) ;;
  *) fail "build must be large or small, not '$build'" ;;
esac
out="$work/netlist_test"
rm -rf "$out"
mkdir -p "$out"
model="$out/${module}_model.v"

# Pick the testbench build. Registers that a testbench reads inside the block
# are listed in aliases and rebuilt in the model from their flip-flops.
dir="$ROOT/dv/unit/$test"
aliases=""
model_params=""
model_free=""
case "$test" in
  etx_classifier)
    args=(BUILD="$build" SEED=rule_priority_and_tokens RTL="$model" OUT="$out/tb")
    ;;
  install)
    # The interlock assertions read a register inside the engine, so the key
    # store checker and the testbench's own model judge the engine alone
    dir="$ROOT/dv/unit/install"
    rtl=$(sed -n "s|^rtl/|$ROOT/rtl/|p" "$ROOT/rtl/ctrl.f" | grep -v "/$module\.v$" | tr '\n' ' ')
    args=(BUILD_NAME="$build" SEED="${build}_back_to_back" BUILD="$out/tb"
      SOURCES="$rtl $model $ROOT/dv/checkers/orb_key_store_checker.sv $ROOT/dv/unit/install/tb_install.sv $ROOT/dv/common/orb_openssl_dpi.c")
    # The key store gives its two engines different CHAN_LSB. With one channel
    # the engine reads CHAN_LSB only inside its generate branch for more than
    # one channel, so one netlist stands for both. Stop if the RTL reads it
    # anywhere else.
    chan=$(awk '{for (i = 1; i < NF; i += 2) if ($i == "NUM_CHAN") print $(i + 1)}' <<<"$ORB_TOP_PARAMS")
    chan=${chan:-$(sed -n 's/^ *parameter integer NUM_CHAN *= *\([0-9]*\).*/\1/p' "$ROOT/rtl/$module.v")}
    if [ "$chan" = 1 ]; then
      uses=$(grep -c "CHAN_LSB" "$ROOT/rtl/$module.v")
      [ "$uses" = 2 ] || fail "CHAN_LSB appears $uses times in $module.v, not in its declaration and channel branch only"
      model_free="CHAN_LSB"
    fi
    ;;
  regs)
    args=(BUILD_NAME="$build" SEED="$([ "$build" = small ] && echo regs_small || echo regs_default)" BUILD="$out/tb"
      SOURCES="$model $ROOT/dv/checkers/orb_axil_checker.sv $ROOT/dv/checkers/orb_regs_checker.sv $ROOT/dv/unit/regs/tb_regs.sv")
    ;;
  irx_parser)
    # The input stage stays RTL and drives the parser. The parser checker reads
    # the hold enable inside the parser, so the testbench's model judges it.
    dir="$ROOT/dv/unit/irx_parser"
    args=(BUILD="$build" SEED=mixed_traffic OBJ="$out/tb"
      SOURCES="$ROOT/rtl/orb_copy_reg.v $ROOT/rtl/orb_irx_input_tok.v $ROOT/rtl/orb_irx_input_window.v $ROOT/rtl/orb_irx_input.v $model $ROOT/dv/checkers/orb_irx_input_checker.sv $ROOT/dv/unit/irx_parser/tb_irx_front.sv")
    ;;
  irx_front_buf)
    dir="$ROOT/dv/unit/irx_parser"
    aliases="count_reg"
    args=(BUILD="$build" UNIT=buf SEED=random OBJ="$out/tb"
      SOURCES="$model $ROOT/dv/unit/irx_parser/tb_irx_front_buf.sv")
    ;;
  regfile)
    # Give the testbench the shape the table was built with. It also sets
    # RESET_VALUE, which the model takes as the default of zero.
    args=(SEED=1 RTL="$model $ROOT/dv/checkers/orb_regfile_checker.sv" OUT="$out/tb" COPT=-O0)
    for name in DEPTH WIDTH ADDR_W RD_PORTS WR_PORTS RESET; do
      value=$(awk -v name="$name" '{for (i = 1; i < NF; i += 2) if ($i == name) print $(i + 1)}' <<<"$ORB_TOP_PARAMS")
      [ -n "$value" ] || fail "the block list gives no $name for the register file"
      args+=("$name=$value")
    done
    model_params="RESET_VALUE 0"
    ;;
  tb_smoke)
    # The top-level test builds the engine from a file list in which the
    # model replaces the module's RTL, with the seed of the build's test list
    dir="$ROOT/dv/tests/cases/tb_smoke"
    rate=$([ "$build" = small ] && echo 100 || echo 400)
    seed=$(awk -v name="tb_smoke_${rate}g" '$1 == name {for (i = 3; i <= NF; i++) if ($i ~ /^SEED=/) print substr($i, 6)}' \
      "$ROOT/dv/lists/tb_${rate}g.list")
    [ -n "$seed" ] || fail "dv/lists/tb_${rate}g.list gives no seed for tb_smoke_${rate}g"
    args=(BUILD="$rate" SEED="$seed" RTL_FILELIST="$out/rtl.f" BUILD_ROOT="$out/tb" JOBS="${ORB_TEST_JOBS:-2}"
      EXTRA_VFLAGS="${ORB_TEST_VFLAGS:-}")
    ;;
  *) fail "no netlist run is defined for unit test $test" ;;
esac
[ -f "$dir/Makefile" ] || fail "no unit test in $dir"

# Read the cell functions of the libraries the flow mapped to
libs=$(cd "$work" && make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$ROOT/syn/config.mk" \
  print-WC_LIB_FILES 2>/dev/null | sed -n "s/^WC_LIB_FILES: //p")
[ -n "$libs" ] || fail "could not read the library list from the flow"

# Flatten the netlist into logic, or with ORB_MODEL_CELLS=1 keep its
# hierarchy and give each cell a module of logic, which needs far less memory
# in Yosys on a build top
cells="${ORB_MODEL_CELLS:-0}"
case "$cells:$test" in
  0:* | 1:tb_smoke) ;;
  *) fail "ORB_MODEL_CELLS=$cells is not set up for unit test $test" ;;
esac

# Keep the RAM macros as instances, since they have no cell function, and
# give them behavioural models of their own
macro_args=()
macro_models=()
macro_cells=""
{
  for lib in $libs; do
    case "$lib" in
      */fakeram* | */fakeregfile*)
        echo "read_liberty -lib $lib"
        macro_args+=(--macro "$lib")
        macro_models+=("$out/$(basename "$lib" .lib).v")
        macro_cells="$macro_cells t:$(basename "$lib" .lib) %d"
        ;;
      *) echo "read_liberty -ignore_miss_func $lib" ;;
    esac
  done
  if [ "$cells" = 1 ]; then
    echo "write_verilog -noattr $out/cells.v"
  else
    echo "read_verilog $netlist"
    echo "hierarchy -check -top $module"
    echo "flatten"
    echo "select -assert-none t:* t:\$* %d$macro_cells"
    echo "opt_clean"
    echo "write_verilog -noattr $out/flat.v"
  fi
} >"$out/model.ys"
if [ "$cells" = 1 ]; then
  echo "netlist_test: writing the cell functions as modules, netlist kept as it is"
else
  echo "netlist_test: writing a flat model of $netlist"
fi
TMPDIR=/tmp yosys -q -l "$out/model.log" -s "$out/model.ys" >/dev/null ||
  fail "yosys could not model the netlist, see $out/model.log"

# Give the model the parameters the block was built with, and stop the
# testbench when it asks for other values
python3 "$ROOT/syn/netlist_model.py" "$([ "$cells" = 1 ] && echo "$netlist" || echo "$out/flat.v")" "$model" "$module" \
  --params "$ORB_TOP_PARAMS${model_params:+ $model_params}" --free "$model_free" --aliases "$aliases" "${macro_args[@]}" \
  --rtl "$(grep -l "^module $module\b" "$ORB_INCLUDE_DIR"/*.v | head -1)" ||
  fail "cannot finish the model"

# List the build's sources with the models in place of the module
if [ "$test" = tb_smoke ]; then
  rtl="$(grep -l "^module $module\b" "$ROOT"/rtl/*.v | head -1)"
  expand() {
    local line
    while read -r line || [ -n "$line" ]; do
      case "$line" in
        "" | "#"* | "//"* | +incdir+*) ;;
        "-f "*) expand "${line#-f }" ;;
        *) echo "$ROOT/$line" ;;
      esac
    done <"$ROOT/$1"
  }
  {
    expand "rtl/orb_macsec_${rate}g.f" | grep -vxF "$rtl"
    printf '%s\n' "$model" "${macro_models[@]}"
    [ "$cells" = 0 ] || echo "$out/cells.v"
  } >"$out/rtl.f"
  echo "netlist_test: $(wc -l <"$out/rtl.f") files in $out/rtl.f, $module from the model"
fi

# Build and run the unit test on the model
echo "netlist_test: make -C $dir run ${args[*]}"
if ! timeout "${ORB_TEST_TIME_LIMIT:-3000}" make --no-print-directory -C "$dir" run "${args[@]}" >"$out/test.log" 2>&1; then
  tail -n 20 "$out/test.log"
  fail "unit test $test fails on the netlist of $module, see $out/test.log"
fi
tail -n 3 "$out/test.log"
echo "netlist_test: PASS ($test on the netlist of $module)"
