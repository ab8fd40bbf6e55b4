# Oribi-MACsec build and test

BUILDS := 400g 100g
BUILD_DIR := build
NPROC := $(shell nproc 2>/dev/null || echo 2)

# Lint waivers, each with its reason:
#   DECLFILENAME  the build wrappers and units are named after their files already;
#                 the waiver covers the shared include file, which holds no module
#   UNUSEDPARAM   build parameters are passed to every unit of both builds and
#                 some units use only a subset of them
VERILATOR_LINT_FLAGS := --lint-only -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM

.PHONY: all ci lint lint-verilator lint-slang test elab model formal mutants mutants-draw regs-header synth pnr coverage clean

all: lint elab test

ci:
	@scripts/ci.sh

lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint: verilator orb_macsec_$$b"; \
	  verilator $(VERILATOR_LINT_FLAGS) -f rtl/orb_macsec_$$b.f --top-module orb_macsec_$$b || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint: slang orb_macsec_$$b"; \
	  slang -q -f rtl/orb_macsec_$$b.f --top orb_macsec_$$b || exit 1; \
	done

test:
	@scripts/run_tests.sh dv/lists

# Loop indices that keep a value between activations of a block become dead
# latches in proc. opt_clean removes those, so any latch left drives logic.
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for b in $(BUILDS); do \
	  echo "elab: yosys orb_macsec_$$b"; \
	  yosys -q -l $(BUILD_DIR)/elab/orb_macsec_$$b.log -p "read_slang -f rtl/orb_macsec_$$b.f --top orb_macsec_$$b; \
	    hierarchy -check -top orb_macsec_$$b; proc; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert" || exit 1; \
	done

model:
	@scripts/run_model.sh model/orb_replay.m:NUM_CHAN=1 model/orb_replay.m:NUM_CHAN=2 model/orb_interlock.m model/orb_chan_input.m

formal:
	@FORMAL_JOBS=$${FORMAL_JOBS:-$(NPROC)} python3 dv/formal/run_formal.py all

mutants:
	@python3 scripts/mutants.py run

mutants-draw:
	@python3 scripts/mutants.py draw

regs-header:
	@python3 scripts/gen_regs_header.py rtl/orb_macsec_defs.vh sw/orb_macsec_regs.h

# Every test list in its coverage build, with the coverage checks that CI runs
coverage:
	@scripts/run_coverage.sh

# Both build tops, bottom-up, timed whole
synth:
	@scripts/synth_top.sh small large

pnr:
	@scripts/run_pnr.sh

clean:
	rm -rf $(BUILD_DIR)
