# A sop inside an open egress frame

TEST = cut
include ../../../tb/tb.mk

run: run-top

.PHONY: run
