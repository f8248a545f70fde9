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

# Synthesis at the slow corner, then timing of the netlist at WC and BC
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
SYN_BUILD := $(BUILD)/syn
SYN_F := syn/syn.f
SYN_SDC := syn/wk_fec.sdc
SYN_SCRIPT := tools/synth.tcl
STA_SCRIPT := tools/sta.tcl
SYN_SUMMARY := tools/synth_summary.sh
SYN_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_STA_LIBS = $(addprefix $(SYN_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz) \
	$(sort $(wildcard $(SYN_LIB_DIR)/fakeram*.lib $(SYN_LIB_DIR)/fakeregfile*.lib))

# The synthesis list is the design list with the RAM wrappers of syn/ram
syn-list-check:
	diff <(grep -v '^rtl/common/wk_ram_' $(RTL_F)) <(grep -v '^-f syn/' $(SYN_F))

# $(1): run name, $(2): top, $(3): parameters
define synth_run
synth-$(1): syn-list-check
	rm -rf $(SYN_BUILD)/$(1)
	mkdir -p $(SYN_BUILD)/$(1)
	$(GATESYN) $(SYN_SCRIPT) $(2) $(SYN_BUILD)/$(1) $(SYN_F) $(SYN_SDC) $(3) \
		2>&1 | tee $(SYN_BUILD)/$(1)/synth.log | { grep -v 'SV-276' || true; }
	for corner in WC BC; do \
		STA_TOP=$(2) STA_NETLIST=$(SYN_BUILD)/$(1)/$(2).v STA_SDC=$(SYN_SDC) \
		STA_CORNER=$$$$corner STA_OUT=$(SYN_BUILD)/$(1) \
		$(LAYPNR) -exit $(STA_SCRIPT) > $(SYN_BUILD)/$(1)/sta_$$$$corner.log 2>&1 \
		|| { tail -20 $(SYN_BUILD)/$(1)/sta_$$$$corner.log; exit 1; }; \
	done
	$(SYN_SUMMARY) $(SYN_BUILD)/$(1)
	awk '$$$$1 == "estimate_setup_slack_WC" && $$$$2 < 0 { print "setup missed at WC"; exit 1 }' \
		$(SYN_BUILD)/$(1)/summary.txt
endef

$(eval $(call synth_run,fec,wk_fec,NumSiso=8))
$(eval $(call synth_run,fec2,wk_fec,NumSiso=2))
$(eval $(call synth_run,siso,wk_siso_array,NumSiso=8))
$(eval $(call synth_run,siso2,wk_siso_array,NumSiso=2))
$(eval $(call synth_run,dma,wk_dma,))
$(eval $(call synth_run,regs,wk_regs_queues,NumSiso=8))

synth: synth-fec

.PHONY: synth syn-list-check synth-fec synth-fec2 synth-siso synth-siso2 synth-dma synth-regs

# Place and route, outside CI: the stock flow on laypnr from the netlist of
# synth-$(PNR_UNIT), then slack at both corners, router DRC and equivalence.
# The virtual clock of the port delays follows the tree at every step.
PNR_UNIT ?= siso2
PNR_TOP_siso2 := wk_siso_array
PNR_TOP_dma := wk_dma
PNR_TOP_fec2 := wk_fec
PNR_PARAMS_siso2 := NumSiso=2
PNR_PARAMS_dma :=
PNR_PARAMS_fec2 := NumSiso=2
PNR_TOP = $(PNR_TOP_$(PNR_UNIT))
PNR_CORES ?= 3
PNR_WORK = $(CURDIR)/$(SYN_BUILD)/pnr-$(PNR_UNIT)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(PNR_TOP)/base
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_ports.tcl \
	WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(PNR_TOP) \
	SYNTH_NETLIST_FILES=$(CURDIR)/$(SYN_BUILD)/$(PNR_UNIT)/$(PNR_TOP).v \
	OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)

pnr: synth-$(PNR_UNIT)
	$(MAKE) pnr-flow pnr-check pnr-eq pnr-summary

# The layout alone, from the netlist that synth-$(PNR_UNIT) left
pnr-flow:
	test -n "$(PNR_TOP)" || { echo "unknown PNR_UNIT $(PNR_UNIT)"; exit 1; }
	test -f $(SYN_BUILD)/$(PNR_UNIT)/$(PNR_TOP).v
	rm -rf $(PNR_WORK)
	mkdir -p $(PNR_WORK)
	$(PNR_FLOW) > $(PNR_WORK)/flow.log 2>&1 || { tail -40 $(PNR_WORK)/flow.log; exit 1; }
	tail -20 $(PNR_WORK)/flow.log

pnr-check:
	rm -f $(PNR_REPORTS)/corner_slack.txt
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl > $(PNR_WORK)/pnr_timing.log 2>&1 \
		|| { tail -20 $(PNR_WORK)/pnr_timing.log; exit 1; }
	cat $(PNR_REPORTS)/corner_slack.txt
	test $$(wc -l < $(PNR_REPORTS)/corner_slack.txt) -eq 4
	awk '$$2 < 0 { print "negative slack:", $$0; bad = 1 } END { exit bad }' \
		$(PNR_REPORTS)/corner_slack.txt
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/tools/pnr_wiring.tcl > $(PNR_WORK)/pnr_wiring.log 2>&1 \
		|| { tail -20 $(PNR_WORK)/pnr_wiring.log; exit 1; }
	grep 'wiring faults: 0' $(PNR_WORK)/pnr_wiring.log
	test -f $(PNR_REPORTS)/5_route_drc.rpt
	drc=$$(grep -c 'violation type' $(PNR_REPORTS)/5_route_drc.rpt || true); \
		echo "router DRC violations: $$drc"; test "$$drc" -eq 0

# Routed netlist against its RTL (the synthesis file list, macros at their pins).
# The whole block at two decoders took 926 s of a 1,200 s budget on a loaded
# machine, so it gets twice that budget to leave room for the final RTL.
PNR_EQ = $(PNR_WORK)/eq
PNR_EQ_BUDGET_siso2 := 1200
PNR_EQ_BUDGET_dma := 1200
PNR_EQ_BUDGET_fec2 := 2400
# The x of the reference must be matched (free) unless a unit names dont_care.
# The SISO array at two decoders leaves the outputs of lanes 2 to 7 undriven.
PNR_EQ_X_siso2 := dont_care
pnr-eq:
	rm -rf $(PNR_EQ)
	mkdir -p $(PNR_EQ)/in
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/net.v
	cp -r $(CURDIR)/$(SYN_BUILD)/$(PNR_UNIT)/stages $(PNR_EQ)/in/stages
	$(GATESYN) ref --top $(PNR_TOP) $(addprefix -G ,$(PNR_PARAMS_$(PNR_UNIT))) \
		$(addprefix --lib ,$(SYN_STA_LIBS)) -o $(PNR_EQ)/in/ref.v \
		--findings $(PNR_EQ)/in/findings.txt -f $(SYN_F)
	cd $(PNR_EQ) && EQ_BUDGET_S=$(PNR_EQ_BUDGET_$(PNR_UNIT)) EQ_GOLDEN_X=$(or $(PNR_EQ_X_$(PNR_UNIT)),free) \
		$(CURDIR)/tools/eq_job.sh $(PNR_TOP) $(SYN_STA_LIBS) > job.yaml
	cd $(PNR_EQ) && $(EQCHECK) --config job.yaml

# Figures of the finished layout in $(PNR_WORK)/summary.txt
pnr-summary:
	tools/pnr_summary.sh $(PNR_WORK) $(PNR_TOP)

.PHONY: pnr pnr-flow pnr-check pnr-eq pnr-summary

# Every layout of the release in turn. A failing unit does not stop the
# others, and the wall time and exit status of each go to pnr_times.txt.
PNR_UNITS := siso2 dma fec2

pnr-all:
	mkdir -p $(SYN_BUILD)
	rm -f $(SYN_BUILD)/pnr_times.txt
	failed=""; \
	for unit in $(PNR_UNITS); do \
	  start=$$(date +%s); \
	  $(MAKE) pnr PNR_UNIT=$$unit && rc=0 || rc=$$?; \
	  echo "$$unit exit $$rc after $$(( $$(date +%s) - start )) s" >> $(SYN_BUILD)/pnr_times.txt; \
	  [[ $$rc -eq 0 ]] || failed="$$failed $$unit"; \
	done; \
	cat $(SYN_BUILD)/pnr_times.txt; \
	test -z "$$failed" || { echo "layout failed:$$failed"; exit 1; }

.PHONY: pnr-all

# SVA checkers of the formal proofs in the second simulator
formal-sva-poppy:
	mkdir -p $(BUILD)/formal/poppy
	$(POPPY) sim -f dv/formal/sva.f --top tb_formal_sva --seed 1 | tee $(BUILD)/formal/poppy/sva.log
	grep -q "^PASS" $(BUILD)/formal/poppy/sva.log

UNIT_TESTS += formal-sva-poppy
.PHONY: formal-sva-poppy

# Top-level smoke and one random run in the second simulator, with every checker bound
POPPY_TOP_SV = $(filter-out $(shell cat dv/checkers.f),$(TOP_SV))
POPPY_TOP_RUNS := smoke:1 random:11

test-poppy-top:
	mkdir -p $(BUILD)/poppy
	for run in $(POPPY_TOP_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; \
	  $(POPPY) sim -f $(RTL_F) $(POPPY_TOP_SV) -f dv/checkers.f $(TOP_C) \
	    -Idv/top -Idv/model --top tb_top --seed $$seed +test=$$name +seed=$$seed \
	    > $(BUILD)/poppy/top-$$name-$$seed.log 2>&1 || { tail -20 $(BUILD)/poppy/top-$$name-$$seed.log; exit 1; }; \
	  grep -E "^$$name: [0-9]+ passed, 0 failed$$" $(BUILD)/poppy/top-$$name-$$seed.log || exit 1; \
	done

TOP_TESTS += test-poppy-top
.PHONY: test-poppy-top

# Gate level, outside CI: a synthesized netlist with the macro models of
# dv/gate in the top-level testbench. The simulator starts every register
# and memory word unknown. Each run of GATE_RUN (NAME:SEED) must pass its
# test and keep every control output known after reset. GATE_SIZE picks the
# netlist: fec2 (two decoders, synth-fec2) or full (eight, synth).
GATE_SIZE ?= fec2
GATE_UNIT_fec2 := fec2
GATE_UNIT_full := fec
GATE_DECODERS_fec2 := 2
GATE_DECODERS_full := 8
GATE_RUN_fec2 := gate_smoke:1 gate_export:702
GATE_RUN_full := gate_smoke:1 gate_export:701
GATE_UNIT = $(GATE_UNIT_$(GATE_SIZE))
ifeq ($(GATE_UNIT),)
$(error unknown GATE_SIZE $(GATE_SIZE), use fec2 or full)
endif
GATE_DECODERS = $(GATE_DECODERS_$(GATE_SIZE))
GATE_BUILD = $(BUILD)/gate/$(GATE_SIZE)
GATE_NETLIST = $(SYN_BUILD)/$(GATE_UNIT)/wk_fec.v
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_SV := rtl/pkg/wk_pkg.sv $(filter-out dv/gate/wk_fec.sv,$(wildcard dv/gate/*.sv)) dv/gate/wk_fec.sv
GATE_RUN ?= $(GATE_RUN_$(GATE_SIZE))
GATE_THREADS ?= 2
# Extra plusargs of every run, such as +gate_unknown_reads for the macro models
GATE_PLUSARGS ?=

$(SYN_BUILD)/fec2/wk_fec.v:
	$(MAKE) synth-fec2

$(SYN_BUILD)/fec/wk_fec.v:
	$(MAKE) synth-fec

# Every macro of the netlist must have a model in dv/gate
gate-netlist: $(GATE_NETLIST)
	test -n "$(GATE_CELLS)" || { echo "no cell models under $(FLOW_HOME)"; exit 1; }
	missing=""; \
	for macro in $$(grep -oE '^ *fake(ram|regfile)[0-9a-z_]* ' $(GATE_NETLIST) | sort -u); do \
	  test -f dv/gate/$$macro.sv || missing="$$missing $$macro"; \
	done; \
	test -z "$$missing" || { echo "no model in dv/gate for:$$missing"; exit 1; }
	mkdir -p $(GATE_BUILD)
	sed 's/^module wk_fec(/module wk_fec_netlist(/' $(GATE_NETLIST) > $(GATE_BUILD)/wk_fec_netlist.v
	grep -q '^module wk_fec_netlist(' $(GATE_BUILD)/wk_fec_netlist.v

# Runs one after another, each on GATE_THREADS threads. A failing run does not
# stop the others, and the target fails at the end.
gate-top: gate-netlist
	failed=""; \
	for run in $(GATE_RUN); do \
	  name=$${run%%:*}; seed=$${run##*:}; \
	  log=$(GATE_BUILD)/top-$$name-$$seed.log; \
	  start=$$(date +%s); ok=1; \
	  $(POPPY) sim $(GATE_SV) $(GATE_BUILD)/wk_fec_netlist.v $(GATE_CELLS) $(POPPY_TOP_SV) \
	    $(TOP_C) -Idv/top -Idv/model --top tb_top -G NumSiso=$(GATE_DECODERS) \
	    --timescale 1ns/10ps -nospecify --threads $(GATE_THREADS) --seed $$seed \
	    +test=$$name +seed=$$seed +gate_decoders=$(GATE_DECODERS) $(GATE_PLUSARGS) \
	    > $$log 2>&1 || { tail -20 $$log; ok=0; }; \
	  echo "$$name seed $$seed: $$(( $$(date +%s) - start )) s"; \
	  grep -E "^$$name: [0-9]+ passed, 0 failed$$" $$log || ok=0; \
	  grep -E "^gate outputs: [1-9][0-9]* of [0-9]+ controls unknown at power-up$$" $$log || ok=0; \
	  grep -E "^gate outputs: [0-9]+ cycles in reset with unknown controls$$" $$log || ok=0; \
	  grep -E "^gate outputs: [1-9][0-9]* cycles known after reset, 0 unknown$$" $$log || ok=0; \
	  [[ $$ok -eq 1 ]] || { failed="$$failed $$name:$$seed"; grep -m 5 -E "ERROR|[Ee]rror" $$log || true; }; \
	done; \
	test -z "$$failed" || { echo "gate-level runs failed:$$failed"; exit 1; }

.PHONY: gate-netlist gate-top
