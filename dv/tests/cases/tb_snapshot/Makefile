# SA snapshots read across installs and disables

TEST = snapshot
include ../../../tb/tb.mk

run: run-top

.PHONY: run
