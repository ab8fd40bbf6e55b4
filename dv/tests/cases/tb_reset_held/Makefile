# Reset with the ingress pipeline held full

TEST = reset_held
include ../../../tb/tb.mk

run: run-top

.PHONY: run
