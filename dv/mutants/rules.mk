# Equivalence proofs of mutant rows that survive their tests (dv/mutants/README.rst)
MUTANT_PROOFS := M03 M06 M09 M41 M42 M43 M44 M47 M51 M60 M63
MUTANT_PROOF_TIMEOUT ?= 5400

.PHONY: mutants-equiv

# Each row is a target of its own, so the proofs run side by side under the job server, and a
# row always leaves its result line for the summary.
MUTANT_EQUIV_BUILD = $(BUILD)/mutants/equiv

mutants-equiv-%:
	mkdir -p $(MUTANT_EQUIV_BUILD)
	BUILD=$(CURDIR)/$(BUILD) TIMEOUT=$(MUTANT_PROOF_TIMEOUT) \
	  dv/mutants/equiv/prove.sh $* > $(MUTANT_EQUIV_BUILD)/$*.txt 2>&1 || true
	cat $(MUTANT_EQUIV_BUILD)/$*.txt

mutants-equiv: $(addprefix mutants-equiv-,$(MUTANT_PROOFS))
	for row in $(MUTANT_PROOFS); do \
	  grep "^$$row: " $(MUTANT_EQUIV_BUILD)/$$row.txt || echo "$$row: NOT proved, no result line"; \
	done > $(MUTANT_EQUIV_BUILD)/summary.txt
	cat $(MUTANT_EQUIV_BUILD)/summary.txt
	test $$(grep -c ": proved equivalent" $(MUTANT_EQUIV_BUILD)/summary.txt) -eq $(words $(MUTANT_PROOFS))
