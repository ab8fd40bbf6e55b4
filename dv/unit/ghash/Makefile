# GHASH unit test
SHELL := /bin/bash

NUM_SEG ?= 8
MAX_SOF ?= 2
# The large build has four channels and the small build one
NUM_CHAN ?= $(if $(filter 8,$(NUM_SEG)),4,1)
CHANNELS ?= 1
ORDER ?= 3
SEED ?= ghash_random_mix
ROOT := $(abspath ../../..)
FRAMES ?= 400
MINLEN ?= 38
MAXLEN ?= 9248
STALL ?= 20
BUBBLE ?= 10
GAP ?= 15
KAT ?= $(ROOT)/dv/tests/cases/gcm_kat.txt
BUILD := $(ROOT)/build/gcm/ghash_$(NUM_SEG)x$(MAX_SOF)_c$(NUM_CHAN)
SOURCES := $(ROOT)/rtl/orb_copy_reg.v $(ROOT)/rtl/orb_gf128_clmul64.v $(ROOT)/rtl/orb_gf128_reduce.v \
	$(ROOT)/rtl/orb_gf128_mul.v $(ROOT)/rtl/orb_gf128_mul_pipe.v \
	$(ROOT)/rtl/orb_delay.v $(ROOT)/rtl/orb_ghash_align.v $(ROOT)/rtl/orb_ghash.v \
	$(ROOT)/dv/gcm/orb_gcm_tb_pkg.sv tb_ghash.sv

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build
run: build
# A run passes only when the testbench ends on its PASS line
	set -o pipefail; $(BUILD)/Vtb_ghash $(RANDOM_INIT) +SEED=$(SEED) +FRAMES=$(FRAMES) +MINLEN=$(MINLEN) +MAXLEN=$(MAXLEN) \
	  +STALL=$(STALL) +BUBBLE=$(BUBBLE) +GAP=$(GAP) +CHANNELS=$(CHANNELS) +ORDER=$(ORDER) +KAT=$(KAT) | tee $(BUILD)/run_$(SEED).log
	! grep -qx FAIL $(BUILD)/run_$(SEED).log && grep -qx PASS $(BUILD)/run_$(SEED).log

build: $(BUILD)/Vtb_ghash

# Lint of the RTL is the lint test's job, so warnings do not stop this build
$(BUILD)/Vtb_ghash: $(SOURCES)
	mkdir -p $(BUILD)
	verilator --binary --output-split-cfuncs 1000 --timing --x-initial unique -j 2 -O3 -CFLAGS -O2 -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl --top-module tb_ghash -GNUM_SEG=$(NUM_SEG) -GMAX_SOF=$(MAX_SOF) -GNUM_CHAN=$(NUM_CHAN) \
	  -Mdir $(BUILD) $(SOURCES)
