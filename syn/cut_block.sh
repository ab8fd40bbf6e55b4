#!/usr/bin/env bash
# Block netlist with submodules cut out
#
# Usage: syn/cut_block.sh OUTDIR TOP "NAME VALUE ..." "MODULE ... -PORT ..." SOURCE...
#
# Every instance of a listed module is removed, and its pins become ports of
# the top (instance.pin). Arguments that start with a dash name ports to drop
# again after the cut, such as copies of the clock or wires that ran from one
# cut instance straight to another. The result is written to OUTDIR/TOP.v as
# a flat, elaborated and unmapped netlist for the flow to synthesize.
set -euo pipefail

out="$1"
top="$2"
params="$3"
spec="$4"
shift 4
[ $# -gt 0 ] || { echo "cut_block: no sources" >&2; exit 1; }
mkdir -p "$out"

# Collect the parameter, cut and drop arguments
overrides=""
set -f
pairs=($params)
for ((i = 0; i + 1 < ${#pairs[@]}; i += 2)); do
  overrides="$overrides -G ${pairs[i]}=${pairs[i + 1]}"
done
cuts=""
drops=""
for item in $spec; do
  case "$item" in
    -*) drops="$drops $top/w:${item#-}" ;;
    *) cuts="$cuts $top/t:$item $top/t:$item\$*" ;;
  esac
done
set +f
[ -n "$cuts" ] || { echo "cut_block: nothing to cut in '$spec'" >&2; exit 1; }
defines=""
macros=""
if [ -n "${ORB_RAMS:-}" ]; then
  defines="-D ORB_FAKERAM"
  for ram in $ORB_RAMS; do
    macros="$macros $FLOW_HOME/platforms/asap7/lib/NLDM/$ram.lib"
  done
fi

# Elaborate with the hierarchy kept, then evert the cut instances
script="$out/cut.ys"
{
  for lib in $macros; do
    echo "read_liberty -lib $lib"
  done
  echo "read_slang --keep-hierarchy $defines -I $(dirname "$1") $* --top $top $overrides"
  echo "hierarchy -top $top"
  echo "select -assert-min 1 $cuts"
  echo "expose -evert $cuts"
  [ -z "$drops" ] || echo "delete -port $drops"
  echo "hierarchy -top $top"
  echo "flatten"
  echo "opt_clean"
  echo "write_verilog -noattr $out/$top.raw.v"
} >"$script"
echo "cut_block: cutting$(printf ' %s' $spec) out of $top"
TMPDIR=/tmp yosys -q -l "$out/cut.log" -s "$script" >/dev/null

# Give the new ports plain names (gen_lane[0].data_pipe.in_block becomes
# gen_lane_0_data_pipe_in_block)
python3 - "$out/$top.raw.v" "$out/$top.v" "$top" <<'EOF'
import re
import sys

source, target, top = sys.argv[1:]
text = open(source, encoding="utf-8").read()
match = re.search(r"^module\s+" + re.escape(top) + r"\b.*?^endmodule", text, re.S | re.M)
if not match:
    sys.exit(f"cut_block: module {top} missing from {source}")
body = match.group(0)
names = set(re.findall(r"^\s*(?:input|output)\s+(?:\[[^\]]*\]\s*)?(\\\S+) ;", body, re.M))
plain = {}
for name in sorted(names):
    new = re.sub(r"_+", "_", re.sub(r"[^A-Za-z0-9_]", "_", name[1:])).strip("_")
    if new in plain.values() or re.search(r"\b" + re.escape(new) + r"\b", body):
        sys.exit(f"cut_block: port name {new} is taken")
    plain[name] = new
for name, new in plain.items():
    body = body.replace(name + " ", new + " ")
open(target, "w", encoding="utf-8").write(text[: match.start()] + body + text[match.end():])
print(f"cut_block: {len(plain)} new ports")
EOF
inputs=$(grep -cE "^\s*input\b" "$out/$top.v" || true)
outputs=$(grep -cE "^\s*output\b" "$out/$top.v" || true)
echo "cut_block: wrote $out/$top.v ($inputs input and $outputs output declarations)"
