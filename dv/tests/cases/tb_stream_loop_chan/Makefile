# Stream agent self-test with four channels sharing the bus

include ../../../tb/tb.mk

NUM_SEG ?= 8
SEED ?= loop_four_channels
OBJ = $(BUILD_ROOT)/loop_chan

run: $(OBJ)/Vorb_tb_loop
	$(OBJ)/Vorb_tb_loop +NUM_SEG=$(NUM_SEG) +NUM_CHAN=4 +SEED=$(SEED) $(call random_init,$(SEED)) || (echo FAIL; exit 1)

$(OBJ)/Vorb_tb_loop: $(TB_DEPS)
	mkdir -p $(OBJ)
	$(VERILATOR) $(VFLAGS) --Mdir $(OBJ) --top-module orb_tb_loop -o Vorb_tb_loop \
		$(MODEL_SRC) $(TB_SRC) $(REPO)/dv/tb/orb_tb_loop.sv

.PHONY: run
