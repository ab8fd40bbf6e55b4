# Register file unit test
# make run DEPTH=n WIDTH=n ADDR_W=n RD_PORTS=n WR_PORTS=n RESET=0|1 RESET_WORD=n SEED=n

ROOT := $(abspath ../../..)
DEPTH ?= 16
WIDTH ?= 8
ADDR_W ?= 4
RD_PORTS ?= 1
WR_PORTS ?= 1
RESET ?= 1
RESET_WORD ?= 0
CYCLES ?= 20000
SEED ?= 1
SHAPE := d$(DEPTH)_w$(WIDTH)_a$(ADDR_W)_r$(RD_PORTS)_p$(WR_PORTS)_s$(RESET)_v$(RESET_WORD)_c$(CYCLES)
OUT := $(ROOT)/build/common/regfile_$(SHAPE)

PARAMS := -GDEPTH=$(DEPTH) -GWIDTH=$(WIDTH) -GADDR_W=$(ADDR_W) -GRD_PORTS=$(RD_PORTS) -GWR_PORTS=$(WR_PORTS) \
	-GRESET=$(RESET) -GRESET_WORD=$(RESET_WORD) -GCYCLES=$(CYCLES)

# Optimization of the C++ model. A flat netlist model of a large table
# compiles for more than half an hour at -O2, so the netlist test builds it
# at -O0.
COPT ?= -O2

RTL := $(ROOT)/rtl/orb_regfile.v $(ROOT)/dv/checkers/orb_regfile_checker.sv

# Width and unused warnings are checked by the lint target on the RTL alone.
VFLAGS := --binary --timing --assert --x-initial unique -j 2 -O2 -CFLAGS $(COPT) -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
	--top-module tb_regfile $(PARAMS)

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build
run: build
	$(OUT)/Vtb_regfile $(RANDOM_INIT) +seed=$(SEED) | tee $(OUT)/run_$(SEED).log
	grep -q '^PASS' $(OUT)/run_$(SEED).log

build: $(OUT)/Vtb_regfile

$(OUT)/Vtb_regfile: $(RTL) tb_regfile.sv
	mkdir -p $(OUT)
	verilator $(VFLAGS) --Mdir $(OUT) $(RTL) tb_regfile.sv >$(OUT)/build.log 2>&1 || \
	  (tail -n 40 $(OUT)/build.log; exit 1)
