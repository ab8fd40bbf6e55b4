# Key store and install engine unit test

ROOT := $(abspath ../../..)
BUILD_NAME ?= large
SEED ?= install_default
BUILD := $(ROOT)/build/ctrl/install_$(BUILD_NAME)

ifeq ($(BUILD_NAME),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_SECY=16 -GNUM_RXSC=32 -GNUM_CHAN=1
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_SECY=64 -GNUM_RXSC=128 -GNUM_CHAN=4
endif

# Channelized mode, large build only
CHAN ?= 0
ifeq ($(CHAN),1)
PARAMS += -GCHAN_EN=1
BUILD := $(BUILD)_chan
endif

VERILATOR ?= verilator
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -j 2 --top-module tb_install -Mdir $(BUILD) -o tb_install \
	+incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/common $(PARAMS) \
	-CFLAGS -O2 -LDFLAGS -lcrypto

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

RTL := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/ctrl.f))
SOURCES := $(RTL) $(ROOT)/dv/checkers/orb_key_store_checker.sv $(ROOT)/dv/checkers/orb_key_store_interlock_sva.sv \
	$(ROOT)/dv/unit/install/tb_install.sv $(ROOT)/dv/common/orb_openssl_dpi.c

.PHONY: run build clean

run: build
	@echo "running tb_install, build $(BUILD_NAME), SEED=$(SEED)"
	timeout 900 $(BUILD)/tb_install $(RANDOM_INIT) +SEED=$(SEED) | tee $(BUILD)/run_$(SEED).log
	@grep -qx PASS $(BUILD)/run_$(SEED).log && ! grep -q '^ERROR\|^FAIL\|%Error\|%Fatal' $(BUILD)/run_$(SEED).log

build: $(BUILD)/tb_install

$(BUILD)/tb_install: $(SOURCES)
	@echo "building tb_install in $(BUILD)"
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) $(SOURCES)

clean:
	rm -rf $(BUILD)
