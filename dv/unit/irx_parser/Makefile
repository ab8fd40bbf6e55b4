# Ingress input stage and parser against the ingress rules model

ROOT := $(abspath ../../..)
BUILD ?= large
SEED ?= mixed_traffic
FRAMES ?=
OBJ := $(ROOT)/build/irx_front/parser_$(BUILD)
TB := tb_irx_front

ifeq ($(BUILD),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_SECY=16 -GNUM_RXSC=32
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_SECY=64 -GNUM_RXSC=128
endif

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
VERILATOR ?= verilator
# The testbench and checkers use wide packed arithmetic on purpose, so width
# warnings stay off outside lint.
VFLAGS = --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -Wno-fatal -Wno-WIDTH \
	--top-module $(TB) -Mdir $(OBJ) -o $(TB) \
	+incdir+$(ROOT)/rtl +define+WITH_PARSER $(PARAMS) -CFLAGS -O2

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

SOURCES := $(ROOT)/rtl/orb_copy_reg.v \
	$(ROOT)/rtl/orb_irx_input_tok.v \
	$(ROOT)/rtl/orb_irx_input_window.v \
	$(ROOT)/rtl/orb_irx_input.v \
	$(ROOT)/rtl/orb_irx_sc_cam.v \
	$(ROOT)/rtl/orb_irx_parser.v \
	$(ROOT)/dv/checkers/orb_irx_input_checker.sv \
	$(ROOT)/dv/checkers/orb_irx_input_order_sva.sv \
	$(ROOT)/dv/checkers/orb_irx_parser_checker.sv \
	$(ROOT)/dv/unit/irx_parser/tb_irx_front.sv

# Channelized mode drives the parser inputs directly, large build only
CHAN_EN ?= 0
ifeq ($(CHAN_EN),1)
PARAMS += -GCHAN_EN=1
OBJ := $(ROOT)/build/irx_front/parser_chan_$(BUILD)
endif

# The front skid buffer has its own testbench
ifeq ($(UNIT),buf)
OBJ := $(ROOT)/build/irx_front/front_buf_$(BUILD)
TB := tb_irx_front_buf
SOURCES := $(ROOT)/rtl/orb_irx_front_buf.v \
	$(ROOT)/dv/unit/irx_parser/tb_irx_front_buf.sv
endif

.PHONY: run build clean

run: build
	@echo "running $(TB) ($(BUILD) build) with SEED=$(SEED)"
	timeout 600 $(OBJ)/$(TB) $(RANDOM_INIT) +SEED=$(SEED) $(if $(FRAMES),+FRAMES=$(FRAMES)) | tee $(OBJ)/run_$(SEED).log
	@grep -qx PASS $(OBJ)/run_$(SEED).log

build: $(OBJ)/$(TB)

$(OBJ)/$(TB): $(SOURCES)
	@echo "building $(TB) ($(BUILD) build) in $(OBJ)"
	@mkdir -p $(OBJ)
	$(VERILATOR) $(VFLAGS) $(SOURCES)

clean:
	rm -rf $(OBJ)
