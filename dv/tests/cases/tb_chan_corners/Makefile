# Channelized mode: directed interleaves and indices outside a channel's part

TEST = chan_corners
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
