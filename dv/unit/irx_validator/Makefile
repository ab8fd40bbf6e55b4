# Ingress validator unit test
ROOT     := $(abspath ../../..)
BUILD    ?= large
SCEN     ?= mixed
SEED     ?= default
FRAMES   ?= 2000
GCM_LAT  ?= 48
CHANS    ?= 1
ORDER    ?= random
STOP     ?= 0
SUITE    ?= any

ifeq ($(BUILD),small)
PARAMS := -GNUM_SEG=2 -GMAX_SOF=1 -GNUM_RXSA=128
else
PARAMS := -GNUM_SEG=8 -GMAX_SOF=2 -GNUM_RXSA=512
endif

OBJ     := $(ROOT)/build/irx/irx_validator_$(BUILD)_$(GCM_LAT)
SOURCES := $(shell cat $(ROOT)/rtl/common.f $(ROOT)/rtl/irx.f | sed -n 's|^rtl/|$(ROOT)/rtl/|p' | grep -v 'orb_irx\.v$$') \
           $(ROOT)/dv/checkers/orb_irx_validator_checker.sv \
           $(ROOT)/dv/checkers/orb_irx_outbuf_checker.sv \
           $(ROOT)/dv/checkers/orb_irx_replay_checker.sv \
           $(ROOT)/dv/checkers/orb_irx_replay_update_sva.sv \
           tb_irx_validator.sv

# Testbench-only warnings are not design findings
VFLAGS := --binary --output-split-cfuncs 1000 --timing --assert -O2 -j 2 -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
          -CFLAGS -O2 +incdir+$(ROOT)/rtl --top-module tb_irx_validator \
          -x-initial unique -x-assign unique $(PARAMS) -GGCM_LAT=$(GCM_LAT)

# Random initial state, seeded from the seed name
include $(ROOT)/dv/common/random_init.mk
RANDOM_INIT = $(call random_init,$(SEED))

.PHONY: run build clean
run: build
	$(OBJ)/Vtb_irx_validator $(RANDOM_INIT) +seed=$(SEED) +scen=$(SCEN) +frames=$(FRAMES) \
	  +chans=$(CHANS) +order=$(ORDER) +stop=$(STOP) +suite=$(SUITE) | tee $(OBJ).log
	@grep -q '^PASS' $(OBJ).log

build: $(OBJ)/Vtb_irx_validator

$(OBJ)/Vtb_irx_validator: $(SOURCES)
	mkdir -p $(OBJ)
	verilator $(VFLAGS) --Mdir $(OBJ) $(SOURCES) >$(OBJ).build.log 2>&1 || (tail -40 $(OBJ).build.log; exit 1)

clean:
	rm -rf $(OBJ) $(OBJ).log $(OBJ).build.log
