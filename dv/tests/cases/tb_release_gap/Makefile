# A frame open at the end of its first beat, with s_irx idle before the third beat

TEST = release_gap
include ../../../tb/tb.mk

run: run-top

.PHONY: run
