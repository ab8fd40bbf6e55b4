# Secured frames cut by a sop on s_irx

TEST = irx_cut
include ../../../tb/tb.mk

run: run-top

.PHONY: run
