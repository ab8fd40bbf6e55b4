# Channelized mode: reconfiguration events spread over the channels

TEST = chan_random
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
