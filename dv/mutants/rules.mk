# Equivalence proofs of mutant rows that survive their tests (dv/mutants/README.rst)
MUTANT_PROOFS := M41
MUTANT_PROOF_TIMEOUT ?= 3600

.PHONY: mutants-equiv

# Every row runs even when an earlier one fails
mutants-equiv:
	mkdir -p $(BUILD)/mutants/equiv
	rm -f $(BUILD)/mutants/equiv/summary.txt
	status=0; \
	for row in $(MUTANT_PROOFS); do \
	  BUILD=$(CURDIR)/$(BUILD) TIMEOUT=$(MUTANT_PROOF_TIMEOUT) dv/mutants/equiv/prove.sh $$row \
	    | tee -a $(BUILD)/mutants/equiv/summary.txt || status=1; \
	done; \
	exit $$status
