# Channelized mode: CHAN register and frames of four channels in each order

TEST = chan_smoke
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
