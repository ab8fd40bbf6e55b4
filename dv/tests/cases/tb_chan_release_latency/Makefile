# Channelized mode: a frame open at the end of its first beat, with the channel's third beat late

TEST = chan_release_latency
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
