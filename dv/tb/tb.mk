# Shared build rules for the top-level tests

SHELL := /bin/bash

REPO ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_ROOT ?= $(REPO)/build/tb
VERILATOR ?= verilator
JOBS ?= 4

# Timing is needed for the class-based agents, and the OpenSSL model needs
# libcrypto. Lint and style warnings are left to the lint run of the design.
VFLAGS = --binary --output-split-cfuncs 1000 --timing --assert --coverage-user -Wno-fatal -Wno-lint -Wno-style \
	-O3 -CFLAGS -O2 -LDFLAGS -lcrypto -j $(JOBS) --x-assign unique --x-initial unique \
	+incdir+$(REPO)/rtl +incdir+$(REPO)/dv/common +incdir+$(REPO)/dv/model +incdir+$(REPO)/dv/tb \
	$(EXTRA_VFLAGS)

MODEL_SRC = $(REPO)/dv/common/orb_openssl_dpi.c $(REPO)/dv/model/orb_model_pkg.sv
TB_SRC = $(REPO)/dv/tb/orb_tb_if.sv $(REPO)/dv/tb/orb_tb_pkg.sv $(REPO)/dv/checkers/orb_stream_checker.sv \
	$(REPO)/dv/checkers/orb_chan_checker.sv $(REPO)/dv/checkers/orb_irx_input_order_sva.sv \
	$(REPO)/dv/checkers/orb_etx_pack_cover.sv $(REPO)/dv/checkers/orb_irx_input_cover.sv \
	$(REPO)/dv/checkers/orb_irx_validator_cover.sv $(REPO)/dv/checkers/orb_key_store_cover.sv \
	$(REPO)/dv/checkers/orb_irx_outbuf_checker.sv
TB_DEPS = $(wildcard $(REPO)/dv/tb/*.sv $(REPO)/dv/tb/*.svh $(REPO)/dv/model/*.sv $(REPO)/dv/checkers/*.sv $(REPO)/dv/common/*)

# Engine testbench, one binary per build (and per pairing) shared by every test. The tests of
# the channelized mode build the same testbench in a folder of their own, because their list
# runs beside the others.
BUILD ?= 400
PAIR ?= 0
CHAN ?= 0
TOP_NAME = tb_$(BUILD)g$(if $(filter 1,$(PAIR)),_pair,)$(if $(filter 1,$(CHAN)),_chan,)
TOP_OBJ = $(BUILD_ROOT)/$(TOP_NAME)
TOP_BIN = $(TOP_OBJ)/Vorb_tb_top
RTL_FILELIST ?= $(REPO)/rtl/orb_macsec_$(BUILD)g.f
RTL_DEPS = $(wildcard $(REPO)/rtl/*.v $(REPO)/rtl/*.vh $(REPO)/rtl/*.f)
TOP_SRC = $(REPO)/dv/tb/orb_tb_dut.sv $(REPO)/dv/tb/orb_tb_top.sv

CYCLES ?= 400000
SIZE ?= 0
RUN_ARGS ?=

# Random initial state, seeded from a seed name
include $(REPO)/dv/common/random_init.mk

# The RTL file list names paths from the repository root
$(TOP_BIN): $(TB_DEPS) $(RTL_DEPS)
	@echo "building $(TOP_NAME) from $(RTL_FILELIST)"
	mkdir -p $(TOP_OBJ)
	cd $(REPO) && $(VERILATOR) $(VFLAGS) --Mdir $(TOP_OBJ) --top-module orb_tb_top -o Vorb_tb_top \
		-GBUILD=$(BUILD) -GPAIR=$(PAIR) $(MODEL_SRC) -f $(RTL_FILELIST) \
		$(TB_SRC) $(TOP_SRC) > $(TOP_OBJ)/build.log 2>&1 || (tail -40 $(TOP_OBJ)/build.log; exit 1)

# A run passes only with exit status 0 and a PASS line from the test
run-top: $(TOP_BIN)
	@echo "running $(TEST) on the $(BUILD)g build, seed $(or $(SEED),$(TEST))"
	@cd $(TOP_OBJ) && set -o pipefail && ./Vorb_tb_top +TEST=$(TEST) +SEED=$(or $(SEED),$(TEST)) \
		+CYCLES=$(CYCLES) +SIZE=$(SIZE) +verilator+error+limit+1000000 $(call random_init,$(or $(SEED),$(TEST))) \
		+verilator+coverage+file+coverage_$(TEST)_$(or $(SEED),$(TEST)).dat $(RUN_ARGS) \
		| tee sim_$(TEST)_$(or $(SEED),$(TEST)).log; status=$$?; \
		python3 $(REPO)/dv/tb/orb_cover_report.py coverage_$(TEST)_$(or $(SEED),$(TEST)).dat; \
		if [ $$status -eq 0 ] && grep -qx PASS sim_$(TEST)_$(or $(SEED),$(TEST)).log; then echo PASS; \
		else echo FAIL; exit 1; fi

# Cover points of every top-level run so far, per build, each bin hit or ruled out
coverage:
	python3 $(REPO)/dv/tb/orb_cover_report.py --ruled-out $(REPO)/dv/tb/cover_ruled_out.tsv \
		$(wildcard $(BUILD_ROOT)/tb_*/coverage_*.dat)

# Reference model self-check, which also writes the vectors for scapy
MODEL_OBJ = $(BUILD_ROOT)/model
MODEL_BIN = $(MODEL_OBJ)/Vorb_model_check
MODEL_VECTORS = $(MODEL_OBJ)/model_vectors.txt

$(MODEL_BIN): $(TB_DEPS)
	mkdir -p $(MODEL_OBJ)
	$(VERILATOR) $(VFLAGS) --Mdir $(MODEL_OBJ) --top-module orb_model_check -o Vorb_model_check \
		$(MODEL_SRC) $(REPO)/dv/model/orb_model_check.sv > $(MODEL_OBJ)/build.log 2>&1 || (tail -40 $(MODEL_OBJ)/build.log; exit 1)
