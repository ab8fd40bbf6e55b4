# Channelized mode: frames of a receive SA in every cycle around the end of its install

TEST = chan_install_end
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
