# Corner cases of the specification

TEST = corners
include ../../../tb/tb.mk

run: run-top

.PHONY: run
