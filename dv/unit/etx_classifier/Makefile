# Egress classifier unit test
# make run BUILD=large|small SEED=<name>

ROOT := $(abspath ../../..)
BUILD ?= large
SEED ?= classifier_default
OUT := $(ROOT)/build/etx/classifier_$(BUILD)

ifeq ($(BUILD),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_RULE=16
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_RULE=64
endif

RTL := $(ROOT)/rtl/orb_etx_classifier.v

# Width and unused warnings are checked by the lint target on the RTL alone.
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -O2 -CFLAGS -O2 -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
	-I$(ROOT)/rtl --top-module tb_etx_classifier $(PARAMS)

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build
run: build
	$(OUT)/Vtb_etx_classifier $(RANDOM_INIT) +seed=$(SEED) | tee $(OUT)/run.log
	grep -q '^PASS' $(OUT)/run.log

build: $(OUT)/Vtb_etx_classifier

$(OUT)/Vtb_etx_classifier: $(RTL) tb_etx_classifier.sv
	mkdir -p $(OUT)
	verilator $(VFLAGS) --Mdir $(OUT) $(RTL) tb_etx_classifier.sv >$(OUT)/build.log 2>&1 || \
	  (tail -n 40 $(OUT)/build.log; exit 1)
