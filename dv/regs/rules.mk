# Register block unit test: register map and software header, rings, arbitration, completion order,
# interrupts and queue reset
REGS_IF := rtl/if/wk_axil_if.sv rtl/if/wk_fetch_if.sv rtl/if/wk_cpl_if.sv rtl/if/wk_qctl_if.sv \
	rtl/if/wk_tbl_if.sv rtl/if/wk_dma_wr_if.sv
REGS_RTL := rtl/pkg/wk_pkg.sv $(REGS_IF) rtl/common/wk_fifo.sv -f rtl/regs/regs.f
REGS_TB_SRC := $(REGS_RTL) -f dv/regs/checkers.f dv/regs/tb_regs.sv dv/regs/wk_regs_header.c \
	-CFLAGS -I$(CURDIR)/sw/include
REGS_TB_DEPS := rtl/pkg/wk_pkg.sv $(REGS_IF) rtl/common/wk_fifo.sv rtl/regs/regs.f \
	$(wildcard rtl/regs/*.sv) dv/regs/checkers.f $(wildcard dv/regs/*.sv dv/regs/*.svh) \
	dv/regs/wk_regs_header.c sw/include/wk_fec_regs.h
REGS_JOBS ?= 2
REGS_SIM_FLAGS := $(subst -j $(NPROC),-j $(REGS_JOBS) --build-jobs $(REGS_JOBS),$(SIM_FLAGS))

UNIT_TESTS += test-regs
.PHONY: test-regs lint-regs

# The bench runs at both product sizes, eight decoders (tb) and two (tb2)
$(BUILD)/regs/tb/Vtb_regs: $(REGS_TB_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(REGS_SIM_FLAGS) --top-module tb_regs --Mdir $(BUILD)/regs/tb -o Vtb_regs \
		-Idv/regs $(REGS_TB_SRC)

$(BUILD)/regs/tb2/Vtb_regs: $(REGS_TB_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(REGS_SIM_FLAGS) --top-module tb_regs -GNumSiso=2 --Mdir $(BUILD)/regs/tb2 \
		-o Vtb_regs -Idv/regs $(REGS_TB_SRC)

test-regs: $(BUILD)/regs/tb/Vtb_regs $(BUILD)/regs/tb2/Vtb_regs
	status=0; \
	$(BUILD)/regs/tb/Vtb_regs +verilator+error+limit+1 || status=1; \
	$(BUILD)/regs/tb2/Vtb_regs +verilator+error+limit+1 || status=1; \
	exit $$status

# Unit lint through a flat-port shell
lint-regs:
	$(VERILATOR) --lint-only -Wall $(LINT_CFG) $(REGS_RTL) dv/regs/wk_regs_lint_top.sv \
		--top-module wk_regs_lint_top
	$(SLANG) $(REGS_RTL) dv/regs/wk_regs_lint_top.sv --top wk_regs_lint_top -Weverything --quiet
