# Keystream farm against an OpenSSL model

ROOT := $(abspath ../../..)
NUM_SEG ?= 8
MAX_SOF ?= 2
# The large build has four channels and the small build one
NUM_CHAN ?= $(if $(filter 8,$(NUM_SEG)),4,1)
CHANNELS ?= 1
NEXT_SEG ?= 0
BUILD := $(ROOT)/build/aes/farm_$(NUM_SEG)_$(MAX_SOF)_c$(NUM_CHAN)_n$(NEXT_SEG)
SEED ?= farm_mixed
FRAMES ?= 400
STALL ?= 25
BUBBLE ?= 10
GAP ?= 30
LONG ?= 5

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

VERILATOR ?= verilator
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -Wno-fatal \
	--top-module tb_aes_farm -Mdir $(BUILD) -o tb_aes_farm \
	-GNUM_SEG=$(NUM_SEG) -GMAX_SOF=$(MAX_SOF) -GNUM_CHAN=$(NUM_CHAN) -GNEXT_SEG=$(NEXT_SEG) \
	+incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/common +incdir+$(ROOT)/dv/unit/aes_farm \
	-CFLAGS -O2 -LDFLAGS -lcrypto

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

RTL := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/common.f $(ROOT)/rtl/aes.f))
SOURCES := $(ROOT)/dv/unit/aes_common/orb_aes_tb_pkg.sv \
	$(RTL) \
	$(ROOT)/dv/checkers/orb_aes_farm_checker.sv \
	$(ROOT)/dv/unit/aes_farm/tb_aes_farm.sv \
	$(ROOT)/dv/common/orb_openssl_dpi.c
DEPS := $(SOURCES) $(ROOT)/dv/unit/aes_farm/farm_classes.svh $(ROOT)/rtl/orb_aes_farm.vh

.PHONY: run build clean

run: build
	@echo "running tb_aes_farm NUM_SEG=$(NUM_SEG) MAX_SOF=$(MAX_SOF) NUM_CHAN=$(NUM_CHAN) NEXT_SEG=$(NEXT_SEG) CHANNELS=$(CHANNELS) SEED=$(SEED)"
	cd $(ROOT) && timeout 600 $(BUILD)/tb_aes_farm $(RANDOM_INIT) +seed=$(SEED) +frames=$(FRAMES) \
		+stall=$(STALL) +bubble=$(BUBBLE) +gap=$(GAP) +long=$(LONG) +channels=$(CHANNELS) | tee $(BUILD)/run_$(SEED).log
	@grep -qx PASS $(BUILD)/run_$(SEED).log && ! grep -q -e '^FAIL' -e '^%Error' $(BUILD)/run_$(SEED).log

build: $(BUILD)/tb_aes_farm

$(BUILD)/tb_aes_farm: $(DEPS)
	@echo "building tb_aes_farm in $(BUILD)"
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) $(SOURCES)

clean:
	rm -rf $(BUILD)
