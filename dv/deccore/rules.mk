# Decoder core test: SISO array, memories, address generator and iteration control
DECCORE_BUILD := $(BUILD)/iter
DECCORE_SRC := rtl/pkg/wk_pkg.sv $(sort $(wildcard rtl/if/*.sv)) rtl/common/wk_ram_1p.sv \
	rtl/common/wk_ram_1r1w.sv rtl/common/wk_fifo.sv
DECCORE_F := rtl/il/il.f rtl/mem/mem.f rtl/siso/siso.f rtl/iter/iter.f
DECCORE_TB := dv/model/wk_model_dpi_pkg.sv dv/deccore/wk_iter_ctrl_checker.sv \
	dv/siso/wk_siso_array_chk.sv dv/siso/wk_siso_array_bind.sv \
	dv/deccore/wk_iter_ctrl_bind.sv dv/deccore/tb_deccore.sv
DECCORE_C := $(MODEL_SRC)
DECCORE_DEPS = $(DECCORE_SRC) $(DECCORE_TB) $(DECCORE_C) $(DECCORE_F) \
	$(shell cat $(DECCORE_F) 2>/dev/null)

# One build per array width
$(DECCORE_BUILD)/n%/Vtb_deccore: $(DECCORE_DEPS)
	mkdir -p $(DECCORE_BUILD)/n$*
	$(VERILATOR) $(SIM_FLAGS) --top-module tb_deccore -GNumSiso=$* \
		--Mdir $(DECCORE_BUILD)/n$* -o Vtb_deccore \
		$(DECCORE_SRC) $(addprefix -f ,$(DECCORE_F)) $(DECCORE_TB) $(DECCORE_C)

.PHONY: test-deccore test-deccore-long
UNIT_TESTS += test-deccore

# Both widths run even when the first one fails, each with its run time. A mutant copy
# (WK_STOP_ON_FAIL) builds the second width only after the first has passed.
test-deccore: $(DECCORE_BUILD)/n8/Vtb_deccore $(if $(WK_STOP_ON_FAIL),,$(DECCORE_BUILD)/n2/Vtb_deccore)
	status=0; \
	for n in 8 2; do \
		if [ -n "$$WK_STOP_ON_FAIL" ]; then \
			[ $$status -eq 0 ] || break; \
			$(MAKE) --no-print-directory $(DECCORE_BUILD)/n$$n/Vtb_deccore || exit 1; \
		fi; \
		SECONDS=0; \
		$(DECCORE_BUILD)/n$$n/Vtb_deccore +verilator+seed+1 +known=$(WK_KNOWN) \
			| tee $(DECCORE_BUILD)/n$$n.log || status=1; \
		echo "test-deccore NumSiso=$$n: $$SECONDS s"; \
	done; \
	exit $$status

# Throughput and long decodes, outside the default suite
test-deccore-long: $(DECCORE_BUILD)/n8/Vtb_deccore $(DECCORE_BUILD)/n2/Vtb_deccore
	status=0; \
	$(DECCORE_BUILD)/n8/Vtb_deccore +verilator+seed+1 +long +known=$(WK_KNOWN) | tee $(DECCORE_BUILD)/n8_long.log \
		|| status=1; \
	$(DECCORE_BUILD)/n2/Vtb_deccore +verilator+seed+1 +long +known=$(WK_KNOWN) | tee $(DECCORE_BUILD)/n2_long.log \
		|| status=1; \
	exit $$status

# Iteration control alone, through a harness that leaves its interfaces open
DECCORE_LINT_SRC := rtl/pkg/wk_pkg.sv rtl/if/wk_dec_if.sv rtl/if/wk_siso_ctl_if.sv \
	rtl/if/wk_mem_ctl_if.sv rtl/if/wk_siso_mem_if.sv rtl/if/wk_dma_wr_if.sv
.PHONY: lint-iter
lint-iter:
	for n in 8 2; do \
		$(VERILATOR) --lint-only -Wall -Wno-UNDRIVEN -Wno-UNUSEDSIGNAL $(LINT_CFG) \
			$(DECCORE_LINT_SRC) -f rtl/iter/iter.f dv/deccore/wk_iter_lint_top.sv \
			--top-module wk_iter_lint_top -GNumSiso=$$n || exit 1; \
		$(SLANG) $(DECCORE_LINT_SRC) -f rtl/iter/iter.f dv/deccore/wk_iter_lint_top.sv \
			--top wk_iter_lint_top -GNumSiso=$$n -Weverything --quiet || exit 1; \
	done
