# Statistics unit test

ROOT := $(abspath ../../..)
BUILD_NAME ?= large
SEED ?= stats_default
MODE ?= random
CNT_W ?= 64
BUILD := $(ROOT)/build/ctrl/stats_$(BUILD_NAME)_$(CNT_W)

ifeq ($(BUILD_NAME),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_SECY=16 -GNUM_RXSC=32
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_SECY=64 -GNUM_RXSC=128
endif

# The testbench compares int model values with the sized codes of the shared
# include, so width warnings are off here. The RTL is linted on its own.
VERILATOR ?= verilator
VFLAGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 --top-module tb_stats -Mdir $(BUILD) -o tb_stats \
	+incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/common $(PARAMS) -GCNT_W=$(CNT_W) \
	-CFLAGS -O2

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

RTL := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/ctrl.f))
SOURCES := $(RTL) $(ROOT)/dv/checkers/orb_stats_checker.sv $(ROOT)/dv/checkers/orb_fifo_checker.sv \
	$(ROOT)/dv/unit/stats/tb_stats.sv

.PHONY: run build clean

run: build
	@echo "running tb_stats, build $(BUILD_NAME), SEED=$(SEED)"
	timeout 900 $(BUILD)/tb_stats $(RANDOM_INIT) +SEED=$(SEED) +MODE=$(MODE) | tee $(BUILD)/run_$(SEED).log
	@grep -qx PASS $(BUILD)/run_$(SEED).log && ! grep -q '^ERROR\|^FAIL\|%Error\|%Fatal' $(BUILD)/run_$(SEED).log

build: $(BUILD)/tb_stats

$(BUILD)/tb_stats: $(SOURCES)
	@echo "building tb_stats in $(BUILD)"
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) $(SOURCES)

clean:
	rm -rf $(BUILD)
