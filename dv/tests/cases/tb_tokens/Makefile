# Install and commit tokens on idle, saturated and held links

TEST = tokens
include ../../../tb/tb.mk

run: run-top

.PHONY: run
