# Commits with frames of the SecY in flight

TEST = commit_flight
include ../../../tb/tb.mk

run: run-top

.PHONY: run
