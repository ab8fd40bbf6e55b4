# Egress input stage against the testbench model
# make run BUILD=large|small TEST=<name> SEED=<name>

ROOT := $(abspath ../../..)
BUILD ?= large
TEST ?= base_mixed
SEED ?= $(TEST)
FRAMES ?= 300
OUT := $(ROOT)/build/etx/input_$(BUILD)

ifeq ($(BUILD),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_CHAN=1
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_CHAN=4
endif

RTL := $(ROOT)/rtl/orb_etx_tok_queue.v $(ROOT)/rtl/orb_etx_input.v
CHECKERS := $(ROOT)/dv/checkers/orb_etx_input_checker.sv

# Width warnings are left on for the RTL through the lint target, not here.
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -O2 -CFLAGS -O2 -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
	-I$(ROOT)/rtl --top-module tb_etx_input $(PARAMS)

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build
run: build
	@echo "running tb_etx_input ($(BUILD) build) test $(TEST) seed $(SEED)"
	$(OUT)/Vtb_etx_input $(RANDOM_INIT) +test=$(TEST) +seed=$(SEED) +frames=$(FRAMES) | tee $(OUT)/$(TEST)_$(SEED).log
	grep -q '^PASS' $(OUT)/$(TEST)_$(SEED).log

build: $(OUT)/Vtb_etx_input

$(OUT)/Vtb_etx_input: $(RTL) $(CHECKERS) tb_etx_input.sv
	@echo "building tb_etx_input ($(BUILD) build) in $(OUT)"
	mkdir -p $(OUT)
	verilator $(VFLAGS) --Mdir $(OUT) $(RTL) $(CHECKERS) tb_etx_input.sv \
	  >$(OUT)/build.log 2>&1 || (tail -n 40 $(OUT)/build.log; exit 1)
