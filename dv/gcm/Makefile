# GCM core test against OpenSSL
SHELL := /bin/bash

NUM_SEG ?= 8
MAX_SOF ?= 2
ENCRYPT ?= 1
# The large build has four channels and the small build one
NUM_CHAN ?= $(if $(filter 8,$(NUM_SEG)),4,1)
CHANNELS ?= 1
ORDER ?= 3
STOP ?= 0
SEED ?= gcm_random_mix
ROOT := $(abspath ../..)
FRAMES ?= 400
MINLEN ?= 38
MAXLEN ?= 9248
STALL ?= 20
BUBBLE ?= 10
GAP ?= 15
DIRECTED ?= 0
NEXT_SEG ?= 0
NEXTCASES ?= 0
NEXTEND ?= 0
SWEEP ?= 0
MIDRESET ?= 0
KAT ?= $(ROOT)/dv/tests/cases/gcm_kat.txt
BUILD := $(ROOT)/build/gcm/core_$(NUM_SEG)x$(MAX_SOF)_e$(ENCRYPT)_c$(NUM_CHAN)_n$(NEXT_SEG)
RTL := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/common.f $(ROOT)/rtl/aes.f $(ROOT)/rtl/gcm.f))
SOURCES := $(RTL) $(ROOT)/dv/checkers/orb_gcm_core_checker.sv $(ROOT)/dv/gcm/orb_gcm_tb_pkg.sv \
	$(ROOT)/dv/gcm/tb_gcm_core.sv

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build
run: build
# A run passes only when the testbench ends on its PASS line
	set -o pipefail; $(BUILD)/Vtb_gcm_core $(RANDOM_INIT) +SEED=$(SEED) +FRAMES=$(FRAMES) +MINLEN=$(MINLEN) +MAXLEN=$(MAXLEN) \
	  +STALL=$(STALL) +BUBBLE=$(BUBBLE) +GAP=$(GAP) +DIRECTED=$(DIRECTED) +SWEEP=$(SWEEP) +MIDRESET=$(MIDRESET) \
	  +CHANNELS=$(CHANNELS) +ORDER=$(ORDER) +STOP=$(STOP) +NEXTCASES=$(NEXTCASES) +NEXTEND=$(NEXTEND) +KAT=$(KAT) | tee $(BUILD)/run_$(SEED).log
	! grep -qx FAIL $(BUILD)/run_$(SEED).log && grep -qx PASS $(BUILD)/run_$(SEED).log

build: $(BUILD)/Vtb_gcm_core

# Lint of the RTL is the lint test's job, so warnings do not stop this build
$(BUILD)/Vtb_gcm_core: $(SOURCES) $(ROOT)/dv/common/orb_openssl_dpi.c
	mkdir -p $(BUILD)
	verilator --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -O3 -CFLAGS -O2 -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl -I$(ROOT)/dv/common --top-module tb_gcm_core \
	  -GNUM_SEG=$(NUM_SEG) -GMAX_SOF=$(MAX_SOF) -GENCRYPT=$(ENCRYPT) -GNUM_CHAN=$(NUM_CHAN) -GNEXT_SEG=$(NEXT_SEG) \
	  -Mdir $(BUILD) $(SOURCES) $(ROOT)/dv/common/orb_openssl_dpi.c -LDFLAGS -lcrypto
