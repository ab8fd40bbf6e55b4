# Transmit SA unit test
# make run BUILD=large|small SEED=<name>

ROOT := $(abspath ../../..)
BUILD ?= large
SEED ?= tx_sa_default
OUT := $(ROOT)/build/etx/tx_sa_$(BUILD)

ifeq ($(BUILD),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_SECY=16
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_SECY=64
endif

RTL := $(ROOT)/rtl/orb_regfile.v $(ROOT)/rtl/orb_tx_sa.v $(ROOT)/dv/checkers/orb_tx_sa_checker.sv $(ROOT)/dv/checkers/orb_tx_sa_pn_sva.sv \
	$(ROOT)/dv/checkers/orb_regfile_checker.sv

# Width and unused warnings are checked by the lint target on the RTL alone.
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -O2 -CFLAGS -O2 -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
	-I$(ROOT)/rtl --top-module tb_etx_tx_sa $(PARAMS)

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build
run: build
	$(OUT)/Vtb_etx_tx_sa $(RANDOM_INIT) +seed=$(SEED) | tee $(OUT)/run.log
	grep -q '^PASS' $(OUT)/run.log

build: $(OUT)/Vtb_etx_tx_sa

$(OUT)/Vtb_etx_tx_sa: $(RTL) tb_etx_tx_sa.sv
	mkdir -p $(OUT)
	verilator $(VFLAGS) --Mdir $(OUT) $(RTL) tb_etx_tx_sa.sv >$(OUT)/build.log 2>&1 || \
	  (tail -n 40 $(OUT)/build.log; exit 1)
