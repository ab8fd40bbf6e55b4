# Short frames behind frame ends at every segment, and m_irx ends per beat

TEST = short_ends
include ../../../tb/tb.mk

run: run-top

.PHONY: run
