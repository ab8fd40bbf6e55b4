# Channelized mode: rollovers on all four channels at once

TEST = chan_rollover
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
