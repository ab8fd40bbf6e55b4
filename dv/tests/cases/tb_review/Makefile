# Review cases S2, S3 and M1 at the ports

TEST = review
include ../../../tb/tb.mk

run: run-top

.PHONY: run
