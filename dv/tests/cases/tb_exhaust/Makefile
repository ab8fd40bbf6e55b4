# Transmit PN exhaustion in 32-bit and XPN suites

TEST = exhaust
include ../../../tb/tb.mk

run: run-top

.PHONY: run
