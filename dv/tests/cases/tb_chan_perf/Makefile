# Channelized mode: saturated channels, throughput and latency in each order

TEST = chan_perf
CHAN = 1
include ../../../tb/tb.mk

run: run-top

.PHONY: run
