# Channelized mode: latency in random order and runs at every size

TEST = chan_latency
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
