# Commands of the synthesis, simulation and equivalence tools, included by the Makefile
GATESYN ?= gatesyn
POPPY ?= poppy

ELAB_FLAGS := --rules chip --no-latches

elab:
	$(GATESYN) lint --top $(TOP) $(ELAB_FLAGS) -f $(RTL_F)
	$(GATESYN) lint --top $(TOP) $(ELAB_FLAGS) -G NumSiso=2 -f $(RTL_F)
