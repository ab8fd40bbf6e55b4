# Ingress input stage against the ingress rules model

ROOT := $(abspath ../../..)
BUILD ?= large
SEED ?= mixed_traffic
FRAMES ?=
# TB=chan runs the channelized testbench of the stage alone, TB=token_wait
# its directed case of a second due token
TB ?= front

ifeq ($(BUILD),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_SECY=16 -GNUM_RXSC=32
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_SECY=64 -GNUM_RXSC=128
endif

ifeq ($(TB),chan)
TOP := tb_irx_input
OBJ := $(ROOT)/build/irx_front/chan_input
PARAMS :=
BENCH := $(ROOT)/dv/unit/irx_input/tb_irx_input.sv
else ifeq ($(TB),token_wait)
TOP := tb_irx_input_token_wait
OBJ := $(ROOT)/build/irx_front/token_wait
PARAMS :=
BENCH := $(ROOT)/dv/unit/irx_input/tb_irx_input_token_wait.sv
else
TOP := tb_irx_front
OBJ := $(ROOT)/build/irx_front/input_$(BUILD)
BENCH := $(ROOT)/dv/unit/irx_parser/tb_irx_front.sv
endif

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
VERILATOR ?= verilator
# The testbench and checkers use wide packed arithmetic on purpose, so width
# warnings stay off outside lint.
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -Wno-fatal -Wno-WIDTH \
	--top-module $(TOP) -Mdir $(OBJ) -o $(TOP) \
	+incdir+$(ROOT)/rtl $(PARAMS) -CFLAGS -O2

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

SOURCES := $(ROOT)/rtl/orb_copy_reg.v \
	$(ROOT)/rtl/orb_irx_input_tok.v \
	$(ROOT)/rtl/orb_irx_input_window.v \
	$(ROOT)/rtl/orb_irx_input.v \
	$(ROOT)/dv/checkers/orb_irx_input_checker.sv \
	$(ROOT)/dv/checkers/orb_irx_input_order_sva.sv \
	$(BENCH)

# The directed case takes its tokens from the commit block
ifeq ($(TB),token_wait)
SOURCES := $(ROOT)/rtl/orb_regs_commit.v $(SOURCES)
endif

.PHONY: run build clean

run: build
	@echo "running $(TOP) ($(BUILD) build, input stage) with SEED=$(SEED)"
	timeout 600 $(OBJ)/$(TOP) $(RANDOM_INIT) +SEED=$(SEED) $(if $(FRAMES),+FRAMES=$(FRAMES)) | tee $(OBJ)/run_$(SEED).log
	@grep -qx PASS $(OBJ)/run_$(SEED).log

build: $(OBJ)/$(TOP)

$(OBJ)/$(TOP): $(SOURCES)
	@echo "building $(TOP) ($(BUILD) build, input stage) in $(OBJ)"
	@mkdir -p $(OBJ)
	$(VERILATOR) $(VFLAGS) $(SOURCES)

clean:
	rm -rf $(OBJ)
