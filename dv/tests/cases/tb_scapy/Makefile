# Model frames against scapy's MACsec layer

include ../../../tb/tb.mk

run: $(MODEL_BIN)
	cd $(MODEL_OBJ) && ./Vorb_model_check +VECTORS=$(MODEL_VECTORS) $(call random_init,model) || (echo FAIL; exit 1)
	python3 $(REPO)/dv/scapy/orb_scapy_check.py $(MODEL_VECTORS)

.PHONY: run
