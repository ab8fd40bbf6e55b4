# Channelized mode: frames whose secure data ends around a beat boundary, with the channel's third beat late

TEST = chan_finish_beat
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
