# Channelized mode: installs of channels stopped inside frames, pending together

TEST = chan_stalled_installs
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
