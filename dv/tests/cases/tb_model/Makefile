# Reference model self-check

include ../../../tb/tb.mk

run: $(MODEL_BIN)
	cd $(MODEL_OBJ) && ./Vorb_model_check +VECTORS=$(MODEL_VECTORS) $(call random_init,model) || (echo FAIL; exit 1)

.PHONY: run
