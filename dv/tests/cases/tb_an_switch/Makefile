# AN switches between frames that meet in one beat

TEST = an_switch
include ../../../tb/tb.mk

run: run-top

.PHONY: run
