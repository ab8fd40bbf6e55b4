# SL against the frame length in every start segment and validateFrames mode

TEST = sl_length
include ../../../tb/tb.mk

run: run-top

.PHONY: run
