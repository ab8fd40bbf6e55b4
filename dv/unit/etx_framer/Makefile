# Egress framer unit test
# make run BUILD=large|small TEST=<name> SEED=<name> [PLUSARGS=+order=rr|random|runs] [TAIL=1]

ROOT := $(abspath ../../..)
BUILD ?= large
TEST ?= random_mix
SEED ?= framer_default
PLUSARGS ?=
TAIL ?= 0
RUN_ARGS := $(PLUSARGS) $(if $(filter 1,$(TAIL)),+tail,)
OUT := $(ROOT)/build/etx/framer_$(BUILD)

ifeq ($(BUILD),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2
endif

RTL := $(ROOT)/rtl/orb_copy_reg.v $(ROOT)/rtl/orb_etx_scan.v $(ROOT)/rtl/orb_etx_expand.v $(ROOT)/rtl/orb_etx_pack.v $(ROOT)/rtl/orb_etx_framer.v \
	$(ROOT)/rtl/orb_etx_tail.v
CHECKERS := $(ROOT)/dv/checkers/orb_etx_framer_checker.sv

# Width warnings are left on for the RTL through the lint target, not here.
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -O2 -CFLAGS -O2 -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
	-I$(ROOT)/rtl --top-module tb_etx_framer $(PARAMS)

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build
run: build
	$(OUT)/Vtb_etx_framer $(RANDOM_INIT) +test=$(TEST) +seed=$(SEED) $(RUN_ARGS) | tee $(OUT)/$(TEST)$(LOG_TAG).log
	grep -q '^PASS' $(OUT)/$(TEST)$(LOG_TAG).log

build: $(OUT)/Vtb_etx_framer

$(OUT)/Vtb_etx_framer: $(RTL) $(CHECKERS) tb_etx_framer.sv
	mkdir -p $(OUT)
	verilator $(VFLAGS) --Mdir $(OUT) $(RTL) $(CHECKERS) tb_etx_framer.sv >$(OUT)/build.log 2>&1 || \
	  (tail -n 40 $(OUT)/build.log; exit 1)
