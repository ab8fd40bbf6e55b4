# Channelized mode: lowestPN commits of two channels during long frames

TEST = chan_lowpn
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
