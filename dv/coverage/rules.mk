# Line and branch coverage of the RTL over the unit and top-level tests, and the test plan's
# cover points (doc/verification.rst)
COV_BUILD := $(BUILD)/cov
COV_DIR := dv/coverage
COV_MIN ?= 90
COV_TIMEOUT ?= 1200
COV_JOBS ?= 2
COV_TOP_JOBS ?= 4
COV_EXCLUDE := $(COV_DIR)/exclusions.txt
COV_POINTS := $(COV_DIR)/wk_cov_points.sv
VERILATOR_COVERAGE ?= verilator_coverage

# This file is read before the test rules, so everything that uses their variables is
# recursive and expands in the recipes
COV_FLAGS = $(subst -j $(NPROC),-j $(COV_JOBS) --build-jobs $(COV_JOBS),$(SIM_FLAGS)) \
	--coverage-line --coverage-user
COV_DEPS := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv dv/*.f dv/*/*.f dv/*/*.sv dv/*/*.svh dv/*/*.c \
	dv/*/*.h dv/*/*.inc sw/include/*.h)

# Sources of each build, from the test rules
COV_SRC_deccore = --top-module tb_deccore $(DECCORE_SRC) $(addprefix -f ,$(DECCORE_F)) \
	$(DECCORE_TB) $(DECCORE_C)
COV_SRC_dma = --top-module tb_dma -f dv/dma/tb_dma.f
COV_SRC_sva = --top-module tb_formal_sva -f dv/formal/sva.f
COV_SRC_il = --top-module tb_il $(IL_TB_FILES) $(MODEL_SRC)
COV_SRC_smoke = --top-module tb_model_smoke $(MODEL_SMOKE_SV) $(MODEL_SRC)
COV_SRC_regs = --top-module tb_regs -Idv/regs $(REGS_TB_SRC)
COV_SRC_sched = --top-module wk_sched_tb $(SCHED_TB_SRC)
COV_SRC_rr = --top-module wk_rr_tb -LDFLAGS -lm -Idv/sched $(RR_TB_SRC) $(MODEL_SRC)
COV_SRC_siso = --top-module tb_siso_array -LDFLAGS -lm $(SISO_TB_SRC) $(MODEL_SRC)
COV_SRC_top = --top-module tb_top -f $(RTL_F) $(TOP_SV) $(TOP_C) -I$(TOP_DIR) $(COV_POINTS) \
	$(COV_DIR)/wk_cov_bind.sv

COV_BINS := $(addprefix $(COV_BUILD)/,$(addsuffix /Vtb,deccore_n8 deccore_n2 dma sva il_n8 il_n2 \
	smoke regs regs_n2 sched rr_n8 rr_n2 siso_n8 siso_n2 top_n8 top_n2))

cov_verilate = mkdir -p $(@D) && $(VERILATOR) $(COV_FLAGS) --Mdir $(@D) -o Vtb $(1) \
	> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_BUILD)/deccore_n%/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_deccore) -GNumSiso=$*)

# The simulator crashes (a fault in its slice pass) on the two-decoder decoder-core bench with
# line coverage since the export area's parity-2 arrays were added, so that build counts only
# the checkers' cover properties. The two-decoder RTL is still counted in the il, SISO and
# top-level builds of that width.
$(COV_BUILD)/deccore_n2/Vtb: COV_FLAGS = $(subst -j $(NPROC),-j $(COV_JOBS) --build-jobs $(COV_JOBS),$(SIM_FLAGS)) \
	--coverage-user
$(COV_BUILD)/il_n%/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_il) -GNumSiso=$*)
$(COV_BUILD)/rr_n%/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_rr) -GNumSiso=$*)
$(COV_BUILD)/siso_n%/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_siso) -GNumSiso=$*)
# The top level heads the longest chain of make ci. Both widths build side by side from one
# job slot, each compiling COV_TOP_JOBS files at once outside the job server. Under the busy
# server of make ci they shared one slot and compiled one file at a time, so the eight-decoder
# build took 15 minutes and the two-decoder build started five minutes late.
$(COV_BUILD)/top_n8/Vtb $(COV_BUILD)/top_n2/Vtb: COV_JOBS = $(COV_TOP_JOBS)
$(COV_BUILD)/top_n8/Vtb $(COV_BUILD)/top_n2/Vtb &: $(COV_DEPS)
	status=0; \
	for decoders in 8 2; do \
		( mkdir -p $(COV_BUILD)/top_n$$decoders && MAKEFLAGS= $(VERILATOR) $(COV_FLAGS) \
			--Mdir $(COV_BUILD)/top_n$$decoders -o Vtb $(COV_SRC_top) -GNumSiso=$$decoders \
			> $(COV_BUILD)/top_n$$decoders/build.log 2>&1 || \
			{ tail -n 40 $(COV_BUILD)/top_n$$decoders/build.log; exit 1; } ) & \
		pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $$status
$(COV_BUILD)/dma/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_dma))
$(COV_BUILD)/sva/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_sva))
$(COV_BUILD)/smoke/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_smoke))
$(COV_BUILD)/regs/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_regs))
$(COV_BUILD)/regs_n2/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_regs) -GNumSiso=2)
$(COV_BUILD)/sched/Vtb: $(COV_DEPS)
	$(call cov_verilate,$(COV_SRC_sched))

# The runs of make test with their arguments. The C self-test of the model has no RTL, and
# the second simulator counts no coverage, so neither runs here.
COV_ARGS_deccore_n8 = +verilator+seed+1 +known=$(WK_KNOWN)
COV_ARGS_deccore_n2 = +verilator+seed+1 +known=$(WK_KNOWN)
COV_ARGS_regs = +verilator+error+limit+1
COV_ARGS_regs_n2 = +verilator+error+limit+1
COV_ARGS_siso_n8 = +verilator+error+limit+10000
COV_ARGS_siso_n2 = +verilator+error+limit+10000
COV_UNIT_RUNS := deccore_n8 deccore_n2 sva il_n8 il_n2 smoke regs regs_n2 sched rr_n8 rr_n2 siso_n8 siso_n2
COV_TOP_RUNS = $(addprefix top_,$(subst :,_,$(TOP_CI_RUNS)))
COV_RUNS = $(COV_TOP_RUNS) $(COV_UNIT_RUNS) $(addprefix dma_,$(DMA_SEEDS))

# Start order, longest first. A unit run costs little beside its build, so the units go by
# the size of their generated C++. The top runs named here took 10 s or more of CPU each.
# These lists only order the start: a run missing here starts after the named ones, and a
# name that is no run is dropped.
COV_UNIT_FIRST := deccore_n8 siso_n8 sva deccore_n2 siso_n2 il_n8 il_n2 dma_1 dma_2 dma_3 \
	rr_n8 rr_n2
COV_TOP_FIRST := top_encode_order_random_78_8 top_encode_order_random_77_8 \
	top_lm_random_mixed_423_2 top_lm_clocks_420_2 top_random_21_2 top_lm_db_decode_404_2 \
	top_lm_random_mixed_421_8 top_db_random_mixed_11_8 top_lm_decode_403_2 \
	top_config_wdog_lowered_101_8 top_random_16_8 top_lm_clocks_419_8 \
	top_hr_random_reorder_320_2 top_hr_random_reorder_317_8 top_lm_random_errors_425_8 \
	top_lm_random_mixed_422_8 top_random_errors_24_8 top_lm_random_errors_424_8 \
	top_hr_random_reorder_314_8 top_config_wdog_lowered_106_2 top_random_12_8 \
	top_db_random_errors_23_8
cov_start = $(filter $(1),$(2)) $(filter-out $(2),$(1))

# Tests whose every run is a coverage run above with the same arguments and a pass check at
# least as strict, so CI takes their verdict from the coverage stage instead of building and
# running them again. A test that gains a run the lists above lack must leave this list.
# test-dma stays out because its own time limit is shorter.
COV_REPEATS := test-top test-deccore test-formal-sva test-il test-regs test-sched test-siso

# Each run leaves its log, its coverage file and a result line: PASS or FAIL, run, reason
cov_result = if [ $(2) ]; then echo "PASS $(1)"; else echo "FAIL $(1) ($(3))"; fi \
	> $(COV_BUILD)/runs/$(1).result
cov_exec = rc=0; timeout $(COV_TIMEOUT) $(1) +verilator+coverage+file+$(COV_BUILD)/dat/$(2).dat \
	> $(COV_BUILD)/runs/$(2).log 2>&1 || rc=$$?; echo $$rc > $(COV_BUILD)/runs/$(2).rc

cov-run-%: $(COV_BUILD)/%/Vtb | $(COV_BUILD)/runs
	@$(call cov_exec,$(COV_BUILD)/$*/Vtb $(COV_ARGS_$*),$*)
	@rc=$$(cat $(COV_BUILD)/runs/$*.rc); \
	$(call cov_result,$*,"$$rc" = 0,exit $$rc)

cov-run-dma_%: $(COV_BUILD)/dma/Vtb | $(COV_BUILD)/runs
	@$(call cov_exec,$(COV_BUILD)/dma/Vtb +verilator+seed+$* +verilator+error+limit+1000,dma_$*)
	@rc=$$(cat $(COV_BUILD)/runs/dma_$*.rc); \
	if tail -n 20 $(COV_BUILD)/runs/dma_$*.log | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
		line=1; else line=0; fi; \
	$(call cov_result,dma_$*,"$$rc" = 0 -a $$line = 1,exit $$rc$(comma) pass line $$line)

# Top runs are top_NAME_SEED_DECODERS, and test names contain underscores. The two widths
# come from one recipe, so every top run waits for both builds. A failing test named in
# KNOWN_FAILURES is reported as KNOWN, as make test-top does, and the simulator writes no
# coverage file for it.
define cov_top_run
	@name=$$(echo $(1) | sed -E 's/_[0-9]+_[0-9]+$$//'); \
	seed=$$(echo $(1) | sed -E 's/.*_([0-9]+)_[0-9]+$$/\1/'); \
	decoders=$$(echo $(1) | sed -E 's/.*_//'); \
	$(call cov_exec,$(COV_BUILD)/top_n$$decoders/Vtb +test=$$name +seed=$$seed \
		+verilator+rand+reset+2 +verilator+seed+$$seed,top_$(1)); \
	rc=$$(cat $(COV_BUILD)/runs/top_$(1).rc); \
	if grep -qE "^$$name: [0-9]+ passed, 0 failed$$" $(COV_BUILD)/runs/top_$(1).log; then \
		line=1; else line=0; fi; \
	if [ "$$rc" != 0 -o $$line != 1 ] && [[ ",$$WK_KNOWN," == *",$$name,"* ]]; then \
		echo "KNOWN top_$(1) (exit $$rc, pass line $$line)" > $(COV_BUILD)/runs/top_$(1).result; \
	else \
		$(call cov_result,top_$(1),"$$rc" = 0 -a $$line = 1,exit $$rc$(comma) pass line $$line); \
	fi
endef

cov-run-top_%_8: $(COV_BUILD)/top_n8/Vtb | $(COV_BUILD)/runs
	$(call cov_top_run,$*_8)

cov-run-top_%_2: $(COV_BUILD)/top_n2/Vtb | $(COV_BUILD)/runs
	$(call cov_top_run,$*_2)

.PHONY: coverage cov-bins cov-runs cov-runs-top cov-runs-units cov-report
cov-bins: $(COV_BINS)

$(COV_BUILD)/runs:
	mkdir -p $(COV_BUILD)/dat $(COV_BUILD)/runs

# Each run waits only for its own build. The top runs and the others go to two sub-makes
# side by side, because one make starts its goals in list order and would hold the top runs
# back until every unit build had started. The lists expand in the recipes because the top
# and DMA runs come from rules read after this file.
cov-runs:
	$(MAKE) --no-print-directory -k $(call sub_jobs,$(NPROC)) cov-runs-top cov-runs-units

cov-runs-top:
	$(MAKE) --no-print-directory -k $(addprefix cov-run-,$(call cov_start,$(COV_TOP_RUNS),$(COV_TOP_FIRST)))

cov-runs-units:
	$(MAKE) --no-print-directory -k \
		$(addprefix cov-run-,$(call cov_start,$(filter-out $(COV_TOP_RUNS),$(COV_RUNS)),$(COV_UNIT_FIRST)))

# Every run must leave a result and a coverage file, or the report fails. A KNOWN run needs no
# coverage file.
cov-report:
	@for run in $(COV_RUNS); do \
		if [ -f $(COV_BUILD)/runs/$$run.result ]; then cat $(COV_BUILD)/runs/$$run.result; \
		else echo "FAIL $$run (no result)"; fi; \
		grep -q '^KNOWN' $(COV_BUILD)/runs/$$run.result 2>/dev/null || \
			[ -s $(COV_BUILD)/dat/$$run.dat ] || echo "FAIL $$run (no coverage file)"; \
	done > $(COV_BUILD)/runs.txt
	@grep '^FAIL\|^KNOWN' $(COV_BUILD)/runs.txt || true
	@echo "$$(grep -c '^PASS' $(COV_BUILD)/runs.txt) runs passed, $$(grep -c '^FAIL' $(COV_BUILD)/runs.txt || true) failed, $$(grep -c '^KNOWN' $(COV_BUILD)/runs.txt || true) known"
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(wildcard $(COV_BUILD)/dat/*.dat)
	rc=0; awk -v min=$(COV_MIN) -v known="$(WK_KNOWN)" -v exclude=$(COV_EXCLUDE) \
		-v points=$(COV_POINTS) -v out=$(COV_BUILD) -f $(COV_DIR)/report.awk \
		$(COV_BUILD)/merged.dat > $(COV_BUILD)/report.txt || rc=$$?; \
	cat $(COV_BUILD)/report.txt; \
	rm -rf $(COV_BUILD)/annotate; \
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_BUILD)/rtl.dat \
		> $(COV_BUILD)/annotate.log 2>&1 || { tail -n 5 $(COV_BUILD)/annotate.log; rc=1; }; \
	echo "details: $(COV_BUILD)/uncovered.txt, excluded.txt, annotate/"; \
	if grep -q '^FAIL' $(COV_BUILD)/runs.txt; then echo "coverage: a run failed"; rc=1; fi; \
	exit $$rc

# Builds and runs side by side, COV_JOBS compile jobs to a build, then the report. Under
# make ci the runs share its job server.
coverage:
	@start=$$(date +%s); status=0; \
	rm -rf $(COV_BUILD)/dat $(COV_BUILD)/runs; \
	$(MAKE) --no-print-directory cov-runs || status=$$?; \
	$(MAKE) --no-print-directory cov-report || status=$$?; \
	echo "coverage run took $$(( $$(date +%s) - start )) s"; exit $$status
