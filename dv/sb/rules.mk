# Soft-buffer path unit test: rate recovery and the soft-buffer manager against the model
SB_BUILD := $(BUILD)/sb_unit
SB_SIM_FLAGS := $(subst -j $(NPROC),-j 2 --build-jobs 2,$(SIM_FLAGS))

SB_TB_SRC := rtl/pkg/wk_pkg.sv rtl/if/wk_load_if.sv rtl/if/wk_wb_if.sv rtl/if/wk_sb_if.sv \
	rtl/if/wk_dma_rd_if.sv rtl/if/wk_dma_wr_if.sv rtl/if/wk_llr_wr_if.sv rtl/if/wk_llr_rb_if.sv \
	rtl/common/wk_fifo.sv rtl/common/wk_ram_1r1w.sv -f rtl/rr/rr.f -f rtl/sb/sb.f \
	dv/model/wk_model_dpi_pkg.sv dv/sched/wk_rr_checker.sv dv/sched/wk_rr_combine_checker.sv \
	dv/sched/wk_rr_soft_checker.sv \
	dv/sched/wk_rr_bind.sv dv/sb/wk_softbuf_checker.sv dv/sb/wk_softbuf_bind.sv \
	dv/sb/tb_sb_pkg.sv dv/sb/tb_sb_rd_dma.sv dv/sb/tb_sb_wr_dma.sv dv/sb/tb_sb.sv
SB_TB_DEPS := $(filter-out -f rtl/rr/rr.f -f rtl/sb/sb.f,$(SB_TB_SRC)) rtl/rr/rr.f rtl/sb/sb.f \
	$(wildcard rtl/rr/*.sv rtl/sb/*.sv) dv/sb/tb_sb_export.svh dv/sb/tb_sb_abort.svh dv/sb/tb_sb_stop.svh \
	$(MODEL_SRC)

UNIT_TESTS += test-sb
.PHONY: test-sb

$(SB_BUILD)/sb%/Vtb_sb: $(SB_TB_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(SB_SIM_FLAGS) --top-module tb_sb -GNumSiso=$* --Mdir $(SB_BUILD)/sb$* \
		-o Vtb_sb -LDFLAGS -lm -Idv/sb $(SB_TB_SRC) $(MODEL_SRC)

# Both builds run even when the first fails. A mutant copy (WK_STOP_ON_FAIL) builds the
# second only after the first has passed.
test-sb: $(SB_BUILD)/sb8/Vtb_sb $(if $(WK_STOP_ON_FAIL),,$(SB_BUILD)/sb2/Vtb_sb)
	status=0; \
	for n in 8 2; do \
		if [ -n "$$WK_STOP_ON_FAIL" ]; then \
			[ $$status -eq 0 ] || break; \
			$(MAKE) --no-print-directory $(SB_BUILD)/sb$$n/Vtb_sb || exit 1; \
		fi; \
		$(SB_BUILD)/sb$$n/Vtb_sb || status=1; \
	done; \
	exit $$status
