# Top-level register smoke test

ROOT := $(abspath ../../..)
BUILD_NAME ?= small
SEED ?= regs_top_$(BUILD_NAME)
BUILD := $(ROOT)/build/top/regs_top_$(BUILD_NAME)

ifeq ($(BUILD_NAME),large)
PARAMS := -GLARGE=1
else
PARAMS := -GLARGE=0
endif
CHAN_MODE ?= 0
PARAMS += -GCHAN_MODE=$(CHAN_MODE)
ifeq ($(CHAN_MODE),1)
BUILD := $(BUILD)_chan
endif

# The register block and key store alone, channelized large build only
CTRL_ONLY ?= 0
PARAMS += -GCTRL_ONLY=$(CTRL_ONLY)
ifeq ($(CTRL_ONLY),1)
BUILD := $(BUILD)_ctrl
endif
TOP := tb_regs_top

# Waivers, each with its reason:
#   WIDTH          the testbench ties idle stream inputs with unsized zeros
#   TIMESCALEMOD   the RTL carries no timescale and runs under the testbench one
VERILATOR ?= verilator
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -Wno-WIDTH -Wno-TIMESCALEMOD \
	--top-module $(TOP) -Mdir $(BUILD) -o $(TOP) $(PARAMS) -CFLAGS -O2

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

TB := dv/checkers/orb_axil_checker.sv dv/checkers/orb_regs_checker.sv \
	dv/checkers/orb_key_store_checker.sv dv/checkers/orb_key_store_interlock_sva.sv \
	dv/unit/regs_top/$(TOP).sv

.PHONY: run build clean

run: build
	@echo "running $(TOP), build $(BUILD_NAME)"
	timeout 600 $(BUILD)/$(TOP) $(RANDOM_INIT) | tee $(BUILD)/run.log
	@grep -qx PASS $(BUILD)/run.log && ! grep -q "^ERROR\|^FAIL\|%Error" $(BUILD)/run.log

build:
	@echo "building $(TOP) in $(BUILD)"
	@mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f rtl/orb_macsec.f $(TB)

clean:
	rm -rf $(BUILD)
