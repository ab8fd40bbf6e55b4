# Register block unit test

ROOT := $(abspath ../../..)
BUILD_NAME ?= large
SEED ?= regs_default
BUILD := $(ROOT)/build/top/regs_$(BUILD_NAME)

ifeq ($(BUILD_NAME),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_SECY=16 -GNUM_RXSC=32 -GNUM_RULE=16
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_SECY=64 -GNUM_RXSC=128 -GNUM_RULE=64 -GNUM_CHAN=4
endif
ifneq ($(CUT_W),)
PARAMS += -GCUT_W=$(CUT_W)
BUILD := $(BUILD)_cut$(CUT_W)
endif

# The channel cases, in either mode, large build only
TB := tb_regs
CHAN_CASES ?= 0
CHAN_EN ?= 0
ifeq ($(CHAN_CASES),1)
PARAMS += -GCHAN_CASES=1 -GCHAN_EN=$(CHAN_EN)
BUILD := $(BUILD)_chan$(CHAN_EN)
endif

# Waivers, each with its reason:
#   WIDTH          the testbench model mixes int addresses with 16-bit register offsets
#   TIMESCALEMOD   the RTL carries no timescale and runs under the testbench one
VERILATOR ?= verilator
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -Wno-WIDTH -Wno-TIMESCALEMOD --top-module $(TB) -Mdir $(BUILD) -o $(TB) \
	+incdir+$(ROOT)/rtl $(PARAMS) -CFLAGS -O2

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

SOURCES := $(ROOT)/rtl/orb_regs_stage.v $(ROOT)/rtl/orb_regs_decode.v $(ROOT)/rtl/orb_regs_commit.v \
	$(ROOT)/rtl/orb_regs.v $(ROOT)/dv/checkers/orb_axil_checker.sv \
	$(ROOT)/dv/checkers/orb_regs_checker.sv $(ROOT)/dv/unit/regs/$(TB).sv

.PHONY: run build clean

run: build
	@echo "running $(TB), build $(BUILD_NAME), SEED=$(SEED)"
	timeout 600 $(BUILD)/$(TB) $(RANDOM_INIT) +SEED=$(SEED) | tee $(BUILD)/run_$(SEED).log
	@grep -qx PASS $(BUILD)/run_$(SEED).log && ! grep -q "^ERROR\|^FAIL\|Assertion failed\|%Error" $(BUILD)/run_$(SEED).log

build: $(BUILD)/$(TB)

$(BUILD)/$(TB): $(SOURCES)
	@echo "building $(TB) in $(BUILD)"
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) $(SOURCES)

clean:
	rm -rf $(BUILD)
