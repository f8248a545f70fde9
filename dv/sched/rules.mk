# Scheduler and rate recovery unit tests, rate recovery with eight and two decoders
SCHED_BUILD := $(BUILD)/sched
SCHED_JOBS ?= 2
SCHED_SIM_FLAGS := $(subst -j $(NPROC),-j $(SCHED_JOBS) --build-jobs $(SCHED_JOBS),$(SIM_FLAGS))

SCHED_TB_SRC := rtl/pkg/wk_pkg.sv rtl/if/wk_fetch_if.sv rtl/if/wk_dma_rd_if.sv rtl/if/wk_tbl_if.sv \
	rtl/if/wk_qctl_if.sv rtl/if/wk_cpl_if.sv rtl/if/wk_load_if.sv rtl/if/wk_dec_if.sv \
	rtl/if/wk_wb_if.sv rtl/if/wk_enc_if.sv -f rtl/sched/sched.f dv/sched/wk_sched_checker.sv \
	dv/sched/wk_sched_fetch_checker.sv dv/sched/wk_sched_wdog_checker.sv \
	dv/formal/wk_sched_own_track.sv dv/formal/wk_sched_own_sva.sv \
	dv/sched/wk_sched_bind.sv dv/sched/wk_sched_tb.sv
SCHED_TB_DEPS := $(filter-out -f rtl/sched/sched.f,$(SCHED_TB_SRC)) rtl/sched/sched.f \
	$(wildcard rtl/sched/*.sv)

RR_TB_SRC := rtl/pkg/wk_pkg.sv rtl/if/wk_load_if.sv rtl/if/wk_dma_rd_if.sv rtl/if/wk_dma_wr_if.sv \
	rtl/if/wk_llr_wr_if.sv \
	rtl/if/wk_llr_rb_if.sv rtl/if/wk_sb_if.sv rtl/common/wk_ram_1r1w.sv -f rtl/rr/rr.f dv/model/wk_model_dpi_pkg.sv dv/sched/wk_rr_checker.sv \
	dv/sched/wk_rr_combine_checker.sv dv/sched/wk_rr_soft_checker.sv dv/sched/wk_rr_bind.sv \
	dv/sched/wk_rr_tb.sv
RR_TB_DEPS := $(filter-out -f rtl/rr/rr.f,$(RR_TB_SRC)) rtl/rr/rr.f $(wildcard rtl/rr/*.sv) \
	dv/sched/wk_rr_tb_readout.svh $(MODEL_SRC)

UNIT_TESTS += test-sched
.PHONY: test-sched

$(SCHED_BUILD)/sched/Vwk_sched_tb: $(SCHED_TB_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(SCHED_SIM_FLAGS) --top-module wk_sched_tb --Mdir $(SCHED_BUILD)/sched \
		-o Vwk_sched_tb $(SCHED_TB_SRC)

$(SCHED_BUILD)/rr%/Vwk_rr_tb: $(RR_TB_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(SCHED_SIM_FLAGS) --top-module wk_rr_tb -GNumSiso=$* --Mdir $(SCHED_BUILD)/rr$* \
		-o Vwk_rr_tb -LDFLAGS -lm -Idv/sched $(RR_TB_SRC) $(MODEL_SRC)

# Every test runs even when an earlier one fails. A mutant copy (WK_STOP_ON_FAIL) builds
# each bench only after the one before has passed.
SCHED_BENCHES := sched/Vwk_sched_tb rr8/Vwk_rr_tb rr2/Vwk_rr_tb

test-sched: $(addprefix $(SCHED_BUILD)/,$(if $(WK_STOP_ON_FAIL),$(firstword $(SCHED_BENCHES)),$(SCHED_BENCHES)))
	status=0; \
	for bench in $(SCHED_BENCHES); do \
		if [ -n "$$WK_STOP_ON_FAIL" ]; then \
			[ $$status -eq 0 ] || break; \
			$(MAKE) --no-print-directory $(SCHED_BUILD)/$$bench || exit 1; \
		fi; \
		$(SCHED_BUILD)/$$bench || status=1; \
	done; \
	exit $$status
