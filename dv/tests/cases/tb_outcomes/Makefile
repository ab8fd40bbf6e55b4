# Ingress outcomes under every suite and mode, and m_irx ends per beat

TEST = outcomes
include ../../../tb/tb.mk

run: run-top

.PHONY: run
