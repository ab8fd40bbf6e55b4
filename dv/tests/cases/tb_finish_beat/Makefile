# Frames whose secure data ends at every byte of a beat's last segment and the next beat's first

TEST = finish_beat
include ../../../tb/tb.mk

run: run-top

.PHONY: run
