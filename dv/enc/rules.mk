# Unit testbench of the encoder with the DMA, against the reference model
ENC_BUILD := $(BUILD)/enc
ENC_RUNS := all:1 all:2 random:3 overlap:4
ENC_TB_FILES := rtl/pkg/wk_pkg.sv \
	rtl/if/wk_axi_if.sv rtl/if/wk_dma_rd_if.sv rtl/if/wk_dma_wr_if.sv rtl/if/wk_enc_if.sv \
	rtl/common/wk_fifo.sv rtl/common/wk_ram_1r1w.sv \
	$(shell cat rtl/dma/dma.f rtl/enc/enc.f) \
	dv/dma/wk_axi_checker.sv dv/dma/wk_dma_client_checker.sv dv/dma/wk_dma_budget_checker.sv \
	dv/dma/wk_dma_wr_checker.sv dv/dma/wk_dma_bind.sv \
	dv/enc/wk_enc_checker.sv dv/enc/wk_enc_bind.sv dv/dma/tb_axi_mem.sv \
	dv/model/wk_model_dpi_pkg.sv dv/enc/tb_enc.sv
ENC_VFLAGS := $(filter-out -j $(NPROC),$(SIM_FLAGS)) -j 2 --build-jobs 2

UNIT_TESTS += test-enc
.PHONY: test-enc perf-enc

$(ENC_BUILD)/obj/tb_enc: $(ENC_TB_FILES) $(MODEL_SRC) $(wildcard dv/model/*.h)
	mkdir -p $(ENC_BUILD)
	$(VERILATOR) $(ENC_VFLAGS) --top-module tb_enc -Mdir $(ENC_BUILD)/obj -o tb_enc \
		$(ENC_TB_FILES) $(MODEL_SRC) > $(ENC_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(ENC_BUILD)/build.log; exit 1; }

# Runs are TEST:SEED; a run passes only on its own result line with no failure. A run that
# hits the wall-clock limit is reported as a time-out, which is no failed check.
define enc_run
	@status=0; for run in $(1); do \
		IFS=: read -r name seed <<< "$$run"; \
		log=$(ENC_BUILD)/$$name-$$seed.log; \
		timeout 600 $(ENC_BUILD)/obj/tb_enc +test=$$name +seed=$$seed +verilator+seed+$$seed \
			+verilator+rand+reset+2 > $$log 2>&1 && rc=0 || rc=$$?; \
		grep -E '^perf ' $$log || true; \
		if [ $$rc = 0 ] && grep -qE "^$$name: [0-9]+ passed, 0 failed$$" $$log; then \
			echo "PASS enc $$name seed $$seed"; \
		elif [ $$rc = 124 ]; then \
			status=1; echo "TIME-OUT enc $$name seed $$seed after 600 s ($$log)"; \
			if [ -n "$$WK_STOP_ON_FAIL" ]; then break; fi; \
		else \
			status=1; echo "FAIL enc $$name seed $$seed ($$log)"; \
			grep -m 5 ERROR $$log || tail -n 5 $$log; \
			if [ -n "$$WK_STOP_ON_FAIL" ]; then break; fi; \
		fi; \
	done; exit $$status
endef

test-enc: $(ENC_BUILD)/obj/tb_enc
	$(call enc_run,$(ENC_RUNS))

# Outside CI: back-to-back encodes at K=6144 and K=512, rate 1/3, 80-cycle memory latency
perf-enc: $(ENC_BUILD)/obj/tb_enc
	$(call enc_run,perf:1)
