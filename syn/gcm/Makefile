# Synthesis of the GHASH unit on ASAP7 at the slow corner

ROOT := $(abspath ../..)
TOP ?= orb_ghash
NUM_SEG ?= 8
MAX_SOF ?= 2
PERIOD ?= 2500
BUILD := $(ROOT)/build/gcm/syn_$(TOP)_$(NUM_SEG)x$(MAX_SOF)
LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
LIB_NAMES := AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120 \
	INVBUF_RVT_SS_nldm_220122
LIBS := $(foreach name,$(LIB_NAMES),$(BUILD)/asap7sc7p5t_$(name).lib)
SEQ_LIB := $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/common.f $(ROOT)/rtl/aes.f $(ROOT)/rtl/gcm.f))

.PHONY: run
run: $(BUILD)/netlist.v
	@echo "timing at $(PERIOD) ps"
	TOP=$(TOP) PERIOD=$(PERIOD) NETLIST=$(BUILD)/netlist.v LIBS="$(SEQ_LIB) $(LIBS)" \
	  sta -no_splash -exit timing.tcl | tee $(BUILD)/timing.rpt

$(BUILD)/%.lib: $(LIB_DIR)/%.lib.gz
	@mkdir -p $(BUILD)
	gunzip -c $< > $@

# Registers map to the DFF cells first so that ABC sees only logic
$(BUILD)/netlist.v: $(SOURCES) $(LIBS)
	@mkdir -p $(BUILD)
	yosys -l $(BUILD)/synth.log -p "read_slang -I$(ROOT)/rtl --top $(TOP) \
	  -G NUM_SEG=$(NUM_SEG) -G MAX_SOF=$(MAX_SOF) $(SOURCES); \
	  synth -top $(TOP) -flatten; \
	  dfflibmap -liberty $(SEQ_LIB); \
	  abc -D $(PERIOD) $(addprefix -liberty ,$(SEQ_LIB) $(LIBS)); \
	  opt_clean; stat $(addprefix -liberty ,$(SEQ_LIB) $(LIBS)); \
	  write_verilog -noattr $@"

# Buffer the netlist and time it again, still without placement
.PHONY: repair
repair: $(BUILD)/netlist.v
	TOP=$(TOP) PERIOD=$(PERIOD) NETLIST=$(BUILD)/netlist.v LIBS="$(SEQ_LIB) $(LIBS)" \
	  openroad -no_splash -exit repair.tcl | tee $(BUILD)/repair.rpt
