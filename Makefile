# Wakefield-FEC: lint, test and elaboration entry points
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
NPROC ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
CC ?= gcc

TOP ?= wk_fec
RTL_F := rtl/wk_fec.f
LINT_CFG := rtl/lint.vlt

# Simulation: SystemVerilog testbenches with the C model over DPI. The model's per-cycle C++
# and the run-time library build at -O1. Its start-up C++ builds unoptimized, because it runs
# once and took most of the compile time of the large builds at -O1.
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -j $(NPROC) \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -CFLAGS -Idv/model -CFLAGS -I$(CURDIR)/dv/model
MODEL_SRC := $(filter-out %_main.c,$(wildcard dv/model/wk_*.c))

# Checks that fail today and are listed in doc/known_issues.rst; they still run and are reported
KNOWN_FAILURES := r56_rv3_alone db_loopback_rv12
comma := ,
empty :=
space := $(empty) $(empty)
export WK_KNOWN := $(subst $(space),$(comma),$(strip $(KNOWN_FAILURES)))

# Compiler cache for the simulator builds when ccache is installed. The cache sits in the
# build folder, so a clean clone starts cold, and a mutant copy keeps the cache of the make
# that started it. Paths are hashed relative to the tree, so the copies hit it too. The two
# sloppiness settings are the ones ccache asks for with precompiled headers.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros
export CCACHE_MAXSIZE ?= 20G
endif

UNIT_TESTS :=
TOP_TESTS :=
-include $(sort $(wildcard dv/*/rules.mk))
-include tools/tools.mk

# Protocol models, outside CI
RUMUR ?= rumur
MODELS := harq_messages job_pipeline

model: $(addprefix model-,$(MODELS))

model-%: dv/protocol/%.m
	@mkdir -p $(BUILD)/protocol
	$(RUMUR) --deadlock-detection stuck $< -o $(BUILD)/protocol/$*.c
	$(CC) -O2 -mcx16 -o $(BUILD)/protocol/$* $(BUILD)/protocol/$*.c -lpthread
	timeout 300 $(BUILD)/protocol/$* | tee $(BUILD)/protocol/$*.log | grep -v "^\s*thread\|further liveness"
	grep -q "No error found" $(BUILD)/protocol/$*.log

# A stage's own sub-make joins the job server of the make that called it, and only runs
# its own number of jobs when it was called alone
sub_jobs = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j $(1))

# Deliberate test bugs, each applied to a copy of the tree (dv/mutants/README.rst)
MUTANT_JOBS ?= $(NPROC)
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_IDS = $(shell tail -n +2 dv/mutants/mutants.tsv | cut -f1)
# Survivors waived with a reason in dv/mutants/README.rst, at most two. A survivor in
# MUTANT_PROOFS (dv/mutants/rules.mk) passes only when its equivalence proof is full, and
# one whose proof is partial or fails stays unproved (a known failure if listed as one).
MUTANT_WAIVED :=

# Start order: the two longest proofs of the last clean-clone run, the other proofs, then
# the rows. The rows take turns by test target, the target with the costliest build first,
# and within a target survivors go first because they run every bench of it. Taking turns
# keeps apart the rows of test-deccore and test-il, whose builds each run eight compilers.
# A row whose target is not listed goes last in its turn.
MUTANT_LONG_PROOFS := M44 M41
MUTANT_TARGET_ORDER := test-deccore test-siso test-enc test-sb test-sched test-il test-dma test-regs
MUTANT_ORDER = $(shell awk -F'\t' -v targets="$(MUTANT_TARGET_ORDER)" -v proofs=" $(MUTANT_PROOFS) " \
	'NR > 1 { rank = split(targets, names, " ") + 1; for (i in names) if (names[i] == $$8) rank = i; \
	print rank, (index(proofs, " " $$1 " ") ? 0 : 1), $$1 }' dv/mutants/mutants.tsv | \
	sort -k1,1n -k2,2n -k3,3 | awk '{ print turn[$$1]++, $$1, $$3 }' | \
	sort -k1,1n -k2,2n | cut -d" " -f3)

# Every row leaves a result line, and a row without one fails the count below. The
# equivalence proofs run beside the rows.
mutants:
	test $(words $(MUTANT_WAIVED)) -le 2
	rm -rf $(MUTANT_BUILD)/results $(MUTANT_BUILD)/equiv/summary.txt
	mkdir -p $(MUTANT_BUILD)/results
	$(MAKE) --no-print-directory -k $(call sub_jobs,$(MUTANT_JOBS)) \
		$(addprefix mutants-equiv-,$(filter $(MUTANT_PROOFS),$(MUTANT_LONG_PROOFS))) mutants-equiv \
		$(addprefix mutant-,$(MUTANT_ORDER)) || true
	for id in $(MUTANT_IDS); do cat $(MUTANT_BUILD)/results/$$id.txt 2>/dev/null || true; done \
		> $(BUILD)/mutants.raw
	grep "^M" $(BUILD)/mutants.raw | sort | tee $(BUILD)/mutants.log
	test $$(grep -c "^M" $(BUILD)/mutants.log) -eq $$(tail -n +2 dv/mutants/mutants.tsv | wc -l)
	@echo "$$(grep -c 'killed by' $(BUILD)/mutants.log) killed, $$(grep -c SURVIVED $(BUILD)/mutants.log) survived, $$(grep -c 'not build\|no longer\|time-out' $(BUILD)/mutants.log) not built"
	@awk 'match($$0, /[0-9]+ CPU-s/) { cpu += substr($$0, RSTART) } \
		END { printf "mutants: rows took %d CPU-s in all\n", cpu }' $(BUILD)/mutants.log
	! grep "SURVIVED\|not build\|no longer\|time-out" $(BUILD)/mutants.log | \
		grep -v "^\($(subst $(space),\|,$(strip $(MUTANT_WAIVED) $(MUTANT_PROOFS) $(filter M%,$(KNOWN_FAILURES))))\):"
	status=0; proved=0; unproved=0; for id in $(MUTANT_PROOFS); do \
		line=$$(grep "^$$id: " $(MUTANT_BUILD)/equiv/summary.txt 2>/dev/null | tail -1 || true); \
		case "$$line" in "$$id: proved equivalent"*) proved=$$((proved + 1)); continue;; esac; \
		unproved=$$((unproved + 1)); \
		echo "mutants: $$id unproved: $${line:-no proof result} ($(MUTANT_BUILD)/equiv)"; \
		case " $(KNOWN_FAILURES) " in *" $$id "*) echo "mutants: $$id is a known failure";; *) status=1;; esac; \
	done; \
	echo "mutants: $$(grep -c "^M" $(BUILD)/mutants.log) rows, $$(grep -c 'killed by' $(BUILD)/mutants.log) killed," \
		"$$proved proved equivalent, $(words $(MUTANT_WAIVED)) waived$(if $(MUTANT_WAIVED), ($(strip $(MUTANT_WAIVED))))," \
		"$$unproved unproved"; \
	exit $$status

mutant-%:
	mkdir -p $(MUTANT_BUILD)/results
	ONLY=$* BUILD=$(CURDIR)/$(BUILD) dv/mutants/run.sh > $(MUTANT_BUILD)/results/$*.txt 2>&1 || true

.PHONY: all ci ci-stages lint test elab clean model mutants
all: lint test elab

# CI runs every stage side by side under one job server, the long ones first. The tests
# whose runs the coverage stage repeats take their verdict from there, so the top level is
# built and run once. With -k every stage finishes and reports before make fails.
CI_JOBS ?= $(NPROC)
CI_TESTS = $(filter-out $(COV_REPEATS),$(UNIT_TESTS) $(TOP_TESTS))
ci:
	start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j $(CI_JOBS) --output-sync=target ci-stages || status=$$?; \
	echo "ci took $$(( $$(date +%s) - start )) s"; exit $$status

ci-stages: mutants coverage formal $(CI_TESTS) lint elab

lint:
	$(VERILATOR) --lint-only -Wall $(LINT_CFG) -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall $(LINT_CFG) -f $(RTL_F) --top-module $(TOP) -GNumSiso=2
	$(SLANG) -f $(RTL_F) --top $(TOP) -Wextra -Werror --quiet
	$(SLANG) -f $(RTL_F) --top $(TOP) -GNumSiso=2 -Wextra -Werror --quiet

test: $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
