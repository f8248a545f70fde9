# Commands of the synthesis, simulation and equivalence tools, included by the Makefile
GATESYN ?= gatesyn
POPPY ?= poppy

ELAB_FLAGS := --rules chip --no-latches

elab:
	$(GATESYN) lint --top $(TOP) $(ELAB_FLAGS) -f $(RTL_F)
	$(GATESYN) lint --top $(TOP) $(ELAB_FLAGS) -G NumSiso=2 -f $(RTL_F)

# Second simulator: the model smoke test, and the top-level smoke test once it exists
POPPY_MODEL_C := $(filter-out %_main.c,$(wildcard dv/model/wk_*.c))
POPPY_SMOKE_SV := rtl/pkg/wk_pkg.sv rtl/il/wk_il_default_pkg.sv dv/model/wk_model_dpi_pkg.sv \
	dv/model/tb_model_smoke.sv

test-poppy:
	mkdir -p $(BUILD)/poppy
	cd $(BUILD)/poppy && $(POPPY) sim $(addprefix $(CURDIR)/,$(POPPY_SMOKE_SV) $(POPPY_MODEL_C)) \
		-I$(CURDIR)/dv/model --top tb_model_smoke --seed 1 | tee model_smoke.log
	grep -q "PASS" $(BUILD)/poppy/model_smoke.log

UNIT_TESTS += test-poppy
.PHONY: test-poppy
