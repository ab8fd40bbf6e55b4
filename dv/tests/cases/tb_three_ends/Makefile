# An end, a whole frame and a frame finished with the beat, all completing with one beat

TEST = three_ends
include ../../../tb/tb.mk

run: run-top

.PHONY: run
