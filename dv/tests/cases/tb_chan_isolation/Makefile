# Channelized mode: one channel stopped with work pending, the others unaffected

TEST = chan_isolation
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
