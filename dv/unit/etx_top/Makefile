# Egress direction smoke test with the GCM core and OpenSSL
# make run BUILD=large|small SEED=<name>

ROOT := $(abspath ../../..)
BUILD ?= large
SEED ?= etx_top_default
FRAMES ?= 400
PLUSARGS ?=
OUT := $(ROOT)/build/etx/top_$(BUILD)

ifeq ($(BUILD),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_SECY=16 -GNUM_RULE=16
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_SECY=64 -GNUM_RULE=64
endif

RTL := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/common.f $(ROOT)/rtl/aes.f $(ROOT)/rtl/gcm.f $(ROOT)/rtl/etx.f))
CHECKERS := $(ROOT)/dv/checkers/orb_etx_framer_checker.sv $(ROOT)/dv/checkers/orb_tx_sa_checker.sv \
	$(ROOT)/dv/checkers/orb_etx_bus_checker.sv

# Width and unused warnings are checked by the lint target on the RTL alone.
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 -O2 -CFLAGS -O2 -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
	-I$(ROOT)/rtl -I$(ROOT)/dv/common --top-module tb_etx_top $(PARAMS) -LDFLAGS -lcrypto

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build
run: build
	$(OUT)/Vtb_etx_top $(RANDOM_INIT) +seed=$(SEED) +frames=$(FRAMES) $(PLUSARGS) | tee $(OUT)/run.log
	grep -q '^PASS' $(OUT)/run.log

build: $(OUT)/Vtb_etx_top

$(OUT)/Vtb_etx_top: $(RTL) $(CHECKERS) tb_etx_top.sv
	mkdir -p $(OUT)
	verilator $(VFLAGS) --Mdir $(OUT) $(RTL) $(CHECKERS) tb_etx_top.sv $(ROOT)/dv/common/orb_openssl_dpi.c \
	  >$(OUT)/build.log 2>&1 || (tail -n 40 $(OUT)/build.log; exit 1)
