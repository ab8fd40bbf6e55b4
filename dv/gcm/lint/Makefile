# Lint, elaboration and structural checks of the GCM core in both builds

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/gcm/lint
COMMON := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/common.f))
AES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/aes.f))
GCM := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/gcm.f))
BUILDS := 8_2_1_4_0 8_2_0_4_0 8_2_0_4_1 8_2_1_1_0 2_1_1_1_0 2_1_0_1_0 2_1_0_1_1
CHECK := proc; flatten; opt_clean; check -assert; \
	select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr

.PHONY: run
run:
	@mkdir -p $(BUILD)
	@set -e; for b in $(BUILDS); do \
	  set -- $$(echo $$b | tr _ ' '); \
	  echo "verilator -Wall NUM_SEG=$$1 MAX_SOF=$$2 ENCRYPT=$$3 NUM_CHAN=$$4 NEXT_SEG=$$5"; \
	  verilator --lint-only -Wall -I$(ROOT)/rtl --top-module orb_gcm_core \
	    -GNUM_SEG=$$1 -GMAX_SOF=$$2 -GENCRYPT=$$3 -GNUM_CHAN=$$4 -GNEXT_SEG=$$5 $(COMMON) $(AES) $(GCM); \
	  echo "slang NUM_SEG=$$1 MAX_SOF=$$2 ENCRYPT=$$3 NUM_CHAN=$$4 NEXT_SEG=$$5"; \
	  slang --quiet -I$(ROOT)/rtl --top orb_gcm_core -G NUM_SEG=$$1 -G MAX_SOF=$$2 \
	    -G ENCRYPT=$$3 -G NUM_CHAN=$$4 -G NEXT_SEG=$$5 $(COMMON) $(AES) $(GCM); \
	done
	@echo "slang with the bound checker"
	@slang --quiet -I$(ROOT)/rtl --top orb_gcm_core --top orb_gcm_core_checker $(COMMON) $(AES) $(GCM) \
	  $(ROOT)/dv/checkers/orb_gcm_core_checker.sv
	@set -e; for b in 8_2_4_0 8_2_4_1 2_1_1_0 2_1_1_1; do \
	  set -- $$(echo $$b | tr _ ' '); \
	  if [ $$4 = 0 ]; then \
	    echo "yosys structural check of orb_ghash NUM_SEG=$$1 MAX_SOF=$$2 NUM_CHAN=$$3"; \
	    yosys -q -l $(BUILD)/yosys_ghash_$$b.log -p "read_slang -I$(ROOT)/rtl --top orb_ghash \
	      -G NUM_SEG=$$1 -G MAX_SOF=$$2 -G NUM_CHAN=$$3 $(COMMON) $(filter-out %orb_gcm_core.v,$(GCM)); $(CHECK)"; \
	  fi; \
	  echo "yosys structural check of orb_gcm_core NUM_SEG=$$1 MAX_SOF=$$2 NUM_CHAN=$$3 NEXT_SEG=$$4"; \
	  yosys -q -l $(BUILD)/yosys_core_$$b.log -p "read_slang -I$(ROOT)/rtl --top orb_gcm_core \
	    -G NUM_SEG=$$1 -G MAX_SOF=$$2 -G NUM_CHAN=$$3 -G NEXT_SEG=$$4 $(COMMON) $(AES) $(GCM); $(CHECK)"; \
	done
	@echo PASS
