# SISO array unit test, bit-exact against the reference model with eight and two decoders
SISO_TB_SRC := rtl/pkg/wk_pkg.sv rtl/if/wk_siso_ctl_if.sv rtl/if/wk_siso_mem_if.sv \
	rtl/common/wk_ram_1p.sv rtl/common/wk_ram_1r1w.sv -f rtl/siso/siso.f \
	dv/model/wk_model_dpi_pkg.sv dv/siso/wk_siso_array_chk.sv dv/siso/wk_siso_array_bind.sv \
	dv/siso/tb_siso_array.sv
SISO_TB_DEPS := $(filter-out -f rtl/siso/siso.f,$(SISO_TB_SRC)) rtl/siso/siso.f \
	$(wildcard rtl/siso/*.sv) $(MODEL_SRC)
SISO_JOBS ?= 2
SISO_SIM_FLAGS := $(subst -j $(NPROC),-j $(SISO_JOBS),$(SIM_FLAGS))

UNIT_TESTS += test-siso
.PHONY: test-siso

$(BUILD)/siso/n%/Vtb_siso_array: $(SISO_TB_DEPS)
	mkdir -p $(BUILD)/siso/n$*
	$(VERILATOR) $(SISO_SIM_FLAGS) --top-module tb_siso_array -GNumSiso=$* \
		--Mdir $(BUILD)/siso/n$* -o Vtb_siso_array -LDFLAGS -lm \
		$(SISO_TB_SRC) $(MODEL_SRC)

# Both builds run even when the first fails, each with its run time. A mutant copy
# (WK_STOP_ON_FAIL) builds the second width only after the first has passed.
test-siso: $(BUILD)/siso/n8/Vtb_siso_array $(if $(WK_STOP_ON_FAIL),,$(BUILD)/siso/n2/Vtb_siso_array)
	status=0; \
	for n in 8 2; do \
		if [ -n "$$WK_STOP_ON_FAIL" ]; then \
			[ $$status -eq 0 ] || break; \
			$(MAKE) --no-print-directory $(BUILD)/siso/n$$n/Vtb_siso_array || exit 1; \
		fi; \
		SECONDS=0; \
		$(BUILD)/siso/n$$n/Vtb_siso_array +verilator+error+limit+10000 || status=1; \
		echo "test-siso NumSiso=$$n: $$SECONDS s"; \
	done; \
	exit $$status
