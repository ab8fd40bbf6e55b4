# Ingress direction test
ROOT   := $(abspath ../../..)
BUILD  ?= large
SCEN   ?= mix
SEED   ?= default
FRAMES ?= 400
SUITE  ?=
CONF   ?=
OFFSET ?=
SCI    ?=
PLUSARGS := $(if $(SUITE),+suite=$(SUITE)) $(if $(CONF),+conf=$(CONF)) \
            $(if $(OFFSET),+offset=$(OFFSET)) $(if $(SCI),+sci=$(SCI))

ifeq ($(BUILD),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_SECY=16 -GNUM_RXSC=32
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_SECY=64 -GNUM_RXSC=128
endif

# Lists that run in parallel build in their own folders
OBJ_DIR ?= irx
OBJ     := $(ROOT)/build/$(OBJ_DIR)/irx_top_$(BUILD)
RTL     := $(shell cat $(ROOT)/rtl/common.f $(ROOT)/rtl/irx_front.f $(ROOT)/rtl/gcm.f $(ROOT)/rtl/aes.f $(ROOT)/rtl/irx.f | sed 's|^rtl/|$(ROOT)/rtl/|')
SOURCES := $(RTL) \
           $(ROOT)/dv/checkers/orb_irx_validator_checker.sv \
           $(ROOT)/dv/checkers/orb_irx_outbuf_checker.sv \
           $(ROOT)/dv/checkers/orb_irx_replay_checker.sv \
           tb_irx_top.sv

# Testbench-only warnings are not design findings
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert --x-initial unique -O2 -j 2 -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
          -CFLAGS -O2 -LDFLAGS -lcrypto +incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/common \
          --top-module tb_irx_top $(PARAMS)

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build clean
run: build
	$(OBJ)/Vtb_irx_top $(RANDOM_INIT) +seed=$(SEED) +scen=$(SCEN) +frames=$(FRAMES) $(PLUSARGS) | tee $(OBJ).log
	@grep -q '^PASS' $(OBJ).log

build: $(OBJ)/Vtb_irx_top

$(OBJ)/Vtb_irx_top: $(SOURCES) $(ROOT)/dv/common/orb_openssl_dpi.c
	mkdir -p $(OBJ)
	verilator $(VFLAGS) --Mdir $(OBJ) $(SOURCES) $(ROOT)/dv/common/orb_openssl_dpi.c \
	  >$(OBJ).build.log 2>&1 || (tail -40 $(OBJ).build.log; exit 1)

clean:
	rm -rf $(OBJ) $(OBJ).log $(OBJ).build.log
