#!/bin/sh
# Concurrent assertion runs
#
# Builds three existing unit tests with the proofs' bound checkers added and
# runs them, each in its own build directory under build/formal/sva.

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
OUT=$ROOT/build/formal/sva
mkdir -p "$OUT"
passed=0
failed=0

# Run one test and record its result
run() {
  name=$1
  shift
  echo "sva: $name started"
  if make --no-print-directory "$@" >"$OUT/$name.log" 2>&1; then
    echo "PASS sva $name"
    passed=$((passed + 1))
  else
    echo "FAIL sva $name, see $OUT/$name.log"
    tail -n 5 "$OUT/$name.log"
    failed=$((failed + 1))
  fi
}

# Transmit PN checker in etx_tx_sa_l
run etx_tx_sa_l -C "$ROOT/dv/unit/etx_tx_sa" run BUILD=large SEED=pn_sequence_and_exhaustion \
  OUT="$OUT/etx_tx_sa_l" \
  RTL="$ROOT/rtl/orb_regfile.v $ROOT/rtl/orb_tx_sa.v $ROOT/dv/checkers/orb_tx_sa_checker.sv $ROOT/dv/checkers/orb_tx_sa_pn_sva.sv"

# Slot interlock checker in install_large
run install_large -C "$ROOT/dv/unit/install" run BUILD_NAME=large SEED=large_back_to_back \
  BUILD="$OUT/install_large" \
  SOURCES="$(sed "s|^|$ROOT/|" "$ROOT/rtl/ctrl.f" | tr '\n' ' ') $ROOT/dv/checkers/orb_key_store_checker.sv $ROOT/dv/checkers/orb_key_store_interlock_sva.sv $ROOT/dv/unit/install/tb_install.sv $ROOT/dv/common/orb_openssl_dpi.c"

# Replay update checker in irx_validator_mixed_l
run irx_validator_mixed_l -C "$ROOT/dv/unit/irx_validator" run BUILD=large SCEN=mixed SEED=mixed_traffic FRAMES=3000 \
  OBJ="$OUT/irx_validator_mixed_l" \
  SOURCES="$(sed -n "s|^rtl/|$ROOT/rtl/|p" "$ROOT/rtl/irx.f" | grep -v 'orb_irx\.v$' | tr '\n' ' ') $ROOT/dv/checkers/orb_irx_validator_checker.sv $ROOT/dv/checkers/orb_irx_replay_checker.sv $ROOT/dv/checkers/orb_irx_replay_update_sva.sv $ROOT/dv/unit/irx_validator/tb_irx_validator.sv"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
