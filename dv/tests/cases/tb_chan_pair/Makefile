# Channelized mode: two engines back to back

TEST = chan_pair
PAIR = 1
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
