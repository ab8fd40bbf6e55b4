# AES lane against FIPS 197 vectors and OpenSSL, and the S-box on every input

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/aes/lane
SBOX_BUILD := $(ROOT)/build/aes/sbox
TEST ?= lane
SEED ?= lane_random
BLOCKS ?= 4000
STALL ?= 30

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

VERILATOR ?= verilator
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -Wno-fatal \
	--top-module tb_aes_lane -Mdir $(BUILD) -o tb_aes_lane \
	+incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/common \
	-CFLAGS -O2 -LDFLAGS -lcrypto

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

RTL := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/common.f $(ROOT)/rtl/aes.f))
SOURCES := $(ROOT)/dv/unit/aes_common/orb_aes_tb_pkg.sv \
	$(RTL) \
	$(ROOT)/dv/unit/aes_lane/tb_aes_lane.sv \
	$(ROOT)/dv/common/orb_openssl_dpi.c

.PHONY: run run-lane run-sbox build clean

run: run-$(TEST)

run-lane: build
	@echo "running tb_aes_lane with SEED=$(SEED)"
	cd $(ROOT) && timeout 600 $(BUILD)/tb_aes_lane $(RANDOM_INIT) +seed=$(SEED) +blocks=$(BLOCKS) \
		+stall=$(STALL) +kat=dv/tests/cases/aes_fips197_kat.txt | tee $(BUILD)/run_$(SEED).log
	@grep -qx PASS $(BUILD)/run_$(SEED).log && ! grep -q -e '^FAIL' -e '^%Error' $(BUILD)/run_$(SEED).log

# The table reference is generated from the S-box definition
run-sbox: $(SBOX_BUILD)/tb_aes_sbox
	@echo "running tb_aes_sbox"
	timeout 60 $(SBOX_BUILD)/tb_aes_sbox $(RANDOM_INIT) | tee $(SBOX_BUILD)/run.log
	@grep -qx PASS $(SBOX_BUILD)/run.log && ! grep -q -e '^FAIL' -e '^%Error' $(SBOX_BUILD)/run.log

$(SBOX_BUILD)/orb_aes_sbox_table.v: $(ROOT)/scripts/gen_aes_sbox.py
	@mkdir -p $(SBOX_BUILD)
	python3 $< $@

$(SBOX_BUILD)/tb_aes_sbox: $(ROOT)/rtl/orb_aes_sbox.v $(SBOX_BUILD)/orb_aes_sbox_table.v \
		$(ROOT)/dv/unit/aes_lane/tb_aes_sbox.sv $(ROOT)/rtl/orb_aes_sbox_fn.vh
	$(VERILATOR) --binary --output-split-cfuncs 1000 --timing --x-initial unique -Wno-fatal --top-module tb_aes_sbox -Mdir $(SBOX_BUILD) \
		-o tb_aes_sbox -CFLAGS -O2 -I$(ROOT)/rtl $(filter %.v %.sv,$^)

build: $(BUILD)/tb_aes_lane

$(BUILD)/tb_aes_lane: $(SOURCES)
	@echo "building tb_aes_lane in $(BUILD)"
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) $(SOURCES)

clean:
	rm -rf $(BUILD) $(SBOX_BUILD)
