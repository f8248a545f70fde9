# Formal proofs of the FIFO, completion slots, fetch arbiter, DMA and the scheduler's buffer
# ownership, and the simulation harness of their SVA checkers
FORMAL_BUILD := $(BUILD)/formal
FORMAL_DIR := $(abspath $(FORMAL_BUILD))
SBY ?= sby
FORMAL_TIMEOUT ?= 1200

# proof folder:task; every task must end in PASS
FORMAL_TASKS := \
	fifo:prove_d2 fifo:prove_d4 fifo:cover_d2 fifo:cover_d4 \
	cpl_slots:prove_s2 cpl_slots:prove_s4 cpl_slots:prove_ring_s4 cpl_slots:cover_s4 \
	queue_arb:prove_w3 queue_arb:cover_w3 \
	dma:bmc_one dma:bmc_two dma:cover_two \
	dma_wr:bus_one dma_wr:client_one dma_wr:data_one dma_wr:bus_two dma_wr:client_two \
	dma_wr:bus_soft dma_wr:client_soft dma_wr:cover_two \
	sched:bmc_short sched:cover_short sched:bmc_full

# The DMA takes its sizes from the package, so its proofs read a copy with
# smaller buses and bursts. Each substitution must match exactly one line.
FORMAL_DMA_SIZES := AddrWidth:48:16 AxiDataWidth:256:32 XferLenWidth:24:8 MaxBurstBeats:4:2 \
	MaxReadsOutstanding:16:4 MaxWritesOutstanding:8:4
export FORMAL_DMA_PKG := $(FORMAL_DIR)/dma_pkg/wk_pkg.sv

$(FORMAL_BUILD)/dma_pkg/wk_pkg.sv: rtl/pkg/wk_pkg.sv dv/formal/rules.mk
	mkdir -p $(@D)
	cp $< $@.tmp
	for size in $(FORMAL_DMA_SIZES); do \
	  name=$${size%%:*}; rest=$${size#*:}; full=$${rest%%:*}; small=$${rest#*:}; \
	  line="  localparam int $$name = $$full;"; \
	  test $$(grep -cxF "$$line" $@.tmp) -eq 1 || { echo "$<: no single line '$$line'"; exit 1; }; \
	  sed -i "s/^  localparam int $$name = $$full;\$$/  localparam int $$name = $$small;/" $@.tmp; \
	done
	mv $@.tmp $@

# The scheduler proofs read a copy with four contexts and 4-bit watchdog windows
FORMAL_SCHED_SIZES := NumCtx:8:4 CtxWidth:3:2 WdogWidth:16:4
export FORMAL_SCHED_PKG := $(FORMAL_DIR)/sched_pkg/wk_pkg.sv

$(FORMAL_BUILD)/sched_pkg/wk_pkg.sv: rtl/pkg/wk_pkg.sv dv/formal/rules.mk
	mkdir -p $(@D)
	cp $< $@.tmp
	for size in $(FORMAL_SCHED_SIZES); do \
	  name=$${size%%:*}; rest=$${size#*:}; full=$${rest%%:*}; small=$${rest#*:}; \
	  line="  localparam int $$name = $$full;"; \
	  test $$(grep -cxF "$$line" $@.tmp) -eq 1 || { echo "$<: no single line '$$line'"; exit 1; }; \
	  sed -i "s/^  localparam int $$name = $$full;\$$/  localparam int $$name = $$small;/" $@.tmp; \
	done
	mv $@.tmp $@

FORMAL_SVA_SRC := $(shell cat dv/formal/sva.f)
FORMAL_SVA_JOBS ?= 2
FORMAL_SVA_FLAGS := $(subst -j $(NPROC),-j $(FORMAL_SVA_JOBS) --build-jobs $(FORMAL_SVA_JOBS),$(SIM_FLAGS))

UNIT_TESTS += test-formal-sva
.PHONY: formal test-formal-sva

# Start order, longest first by the task times of a make ci. It only orders the start: a
# task missing here starts last, and a name that is no task is dropped.
FORMAL_ORDER := dma:bmc_two dma_wr:client_one dma:bmc_one dma_wr:client_two dma_wr:data_one \
	dma_wr:client_soft dma_wr:bus_two dma_wr:bus_soft dma_wr:bus_one dma:cover_two sched:bmc_full \
	sched:bmc_short dma_wr:cover_two cpl_slots:prove_ring_s4 sched:cover_short fifo:prove_d4 cpl_slots:prove_s4 queue_arb:prove_w3 \
	cpl_slots:prove_s2 fifo:prove_d2 cpl_slots:cover_s4 queue_arb:cover_w3 fifo:cover_d2 fifo:cover_d4
FORMAL_START = $(filter $(FORMAL_TASKS),$(FORMAL_ORDER)) $(filter-out $(FORMAL_ORDER),$(FORMAL_TASKS))

# Every task runs, side by side under make -j, even when another one fails. Each leaves
# one result line, and the summary lists them in FORMAL_TASKS order with a task that left
# none as MISSING. TMPDIR is kept short because ABC can hang on a long one.
FORMAL_JOBS ?= $(NPROC)
formal:
	rm -rf $(FORMAL_BUILD)/results
	mkdir -p $(FORMAL_BUILD)/results
	$(MAKE) --no-print-directory -k $(call sub_jobs,$(FORMAL_JOBS)) \
		$(addprefix formal-task-,$(subst :,.,$(FORMAL_START))) || true
	@status=0; passed=0; failed=0; \
	printf '%-24s %-8s %s\n' task result seconds > $(FORMAL_BUILD)/summary.txt; \
	for entry in $(subst :,.,$(FORMAL_TASKS)); do \
	  line=$$(cat $(FORMAL_BUILD)/results/$$entry.txt 2>/dev/null || true); \
	  if [ -z "$$line" ]; then line=$$(printf '%-24s %-8s %s' $${entry/./\/} MISSING -); fi; \
	  if [ "$$(echo "$$line" | awk '{ print $$2 }')" = PASS ]; then passed=$$((passed + 1)); \
	  else status=1; failed=$$((failed + 1)); fi; \
	  echo "$$line" | tee -a $(FORMAL_BUILD)/summary.txt; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	exit $$status

formal-task-%: $(FORMAL_BUILD)/dma_pkg/wk_pkg.sv $(FORMAL_BUILD)/sched_pkg/wk_pkg.sv
	@proof=$$(echo $* | cut -d. -f1); task=$$(echo $* | cut -d. -f2-); \
	rm -rf $(FORMAL_DIR)/$$proof/$$task; \
	mkdir -p $(FORMAL_DIR)/$$proof $(FORMAL_BUILD)/results; \
	start=$$(date +%s); rc=0; \
	( cd dv/formal/$$proof && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f \
	    -d $(FORMAL_DIR)/$$proof/$$task $$proof.sby $$task \
	    > $(FORMAL_DIR)/$$proof/$$task.log 2>&1 ) || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_BUILD)/$$proof/$$task.log | tail -1 | cut -c7- || true); \
	if [ $$rc -eq 124 ]; then result=TIMEOUT; fi; \
	if [ -z "$$result" ]; then result=ERROR; fi; \
	if [ $$rc -ne 0 ] && [ "$$result" = PASS ]; then result=ERROR; fi; \
	printf '%-24s %-8s %s\n' $$proof/$$task $$result $$seconds | tee $(FORMAL_BUILD)/results/$*.txt

$(FORMAL_BUILD)/sva/Vtb_formal_sva: dv/formal/sva.f $(FORMAL_SVA_SRC)
	mkdir -p $(@D)
	$(VERILATOR) $(FORMAL_SVA_FLAGS) --top-module tb_formal_sva --Mdir $(FORMAL_BUILD)/sva \
		-o Vtb_formal_sva -f dv/formal/sva.f

test-formal-sva: $(FORMAL_BUILD)/sva/Vtb_formal_sva
	$(FORMAL_BUILD)/sva/Vtb_formal_sva
