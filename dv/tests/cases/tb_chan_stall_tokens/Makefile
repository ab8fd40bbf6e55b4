# Channelized mode: commits and installs of a stopped channel

TEST = chan_stall_tokens
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
