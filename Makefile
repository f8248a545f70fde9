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

# Simulation: SystemVerilog testbenches with the C model over DPI
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -j $(NPROC) \
	-CFLAGS -O1 -CFLAGS -Idv/model -CFLAGS -I$(CURDIR)/dv/model
MODEL_SRC := $(filter-out %_main.c,$(wildcard dv/model/wk_*.c))

# Checks that fail today and are listed in doc/known_issues.rst; they still run and are reported
KNOWN_FAILURES := r56_rv3_alone cp_timeout_encode M41
comma := ,
empty :=
space := $(empty) $(empty)
export WK_KNOWN := $(subst $(space),$(comma),$(strip $(KNOWN_FAILURES)))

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

# Deliberate test bugs, each applied to a copy of the tree (dv/mutants/README.rst)
MUTANT_JOBS ?= 4
# Survivors shown equivalent, with the reason in dv/mutants/README.rst
MUTANT_WAIVED := M03 M06
mutants:
	mkdir -p $(BUILD)
	tail -n +2 dv/mutants/mutants.tsv | cut -f1 | \
		xargs -P $(MUTANT_JOBS) -I{} env ONLY={} BUILD=$(CURDIR)/$(BUILD) dv/mutants/run.sh \
		> $(BUILD)/mutants.raw || true
	grep "^M" $(BUILD)/mutants.raw | sort | tee $(BUILD)/mutants.log
	test $$(grep -c "^M" $(BUILD)/mutants.log) -eq $$(tail -n +2 dv/mutants/mutants.tsv | wc -l)
	@echo "$$(grep -c 'killed by' $(BUILD)/mutants.log) killed, $$(grep -c SURVIVED $(BUILD)/mutants.log) survived, $$(grep -c 'not build\|no longer' $(BUILD)/mutants.log) not built"
	! grep "SURVIVED\|not build\|no longer" $(BUILD)/mutants.log | \
		grep -v "^\($(subst $(space),\|,$(MUTANT_WAIVED) $(filter M%,$(KNOWN_FAILURES)))\):"


.PHONY: all ci lint test elab clean model mutants
all: lint test elab

# Stages in order; the tests build side by side
CI_JOBS ?= 4
ci:
	$(MAKE) lint
	$(MAKE) -j $(CI_JOBS) --output-sync=target test
	$(MAKE) elab
	$(MAKE) formal
	$(MAKE) coverage
	$(MAKE) mutants

lint:
	$(VERILATOR) --lint-only -Wall $(LINT_CFG) -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall $(LINT_CFG) -f $(RTL_F) --top-module $(TOP) -GNumSiso=2
	$(SLANG) -f $(RTL_F) --top $(TOP) -Wextra -Werror --quiet
	$(SLANG) -f $(RTL_F) --top $(TOP) -GNumSiso=2 -Wextra -Werror --quiet

test: $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
