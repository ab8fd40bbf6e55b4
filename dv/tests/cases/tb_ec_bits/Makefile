# E and C bits used apart under each validateFrames mode

TEST = ec_bits
include ../../../tb/tb.mk

run: run-top

.PHONY: run
