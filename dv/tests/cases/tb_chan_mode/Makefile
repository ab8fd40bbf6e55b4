# Channelized mode: chan_mode across resets

TEST = chan_mode
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
