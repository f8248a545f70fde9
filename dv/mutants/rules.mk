# Equivalence proofs of mutant rows that survive their tests (dv/mutants/README.rst)
MUTANT_PROOFS := M41 M42 M43 M44 M47 M51
# Rows proved at the sizes of the formal proofs, with the package copy of make formal
MUTANT_PROOFS_FORMAL_PKG := M41
MUTANT_PROOF_TIMEOUT ?= 3600

.PHONY: mutants-equiv

# The scheduler (M41) is compared at the sizes of its formal proofs (four contexts), from the
# package copy that make formal writes. Every row runs even when an earlier one fails.
mutants-equiv: $(FORMAL_BUILD)/sched_pkg/wk_pkg.sv
	mkdir -p $(BUILD)/mutants/equiv
	rm -f $(BUILD)/mutants/equiv/summary.txt
	status=0; \
	for row in $(MUTANT_PROOFS); do \
	  pkg=; \
	  case " $(MUTANT_PROOFS_FORMAL_PKG) " in *" $$row "*) pkg=$(abspath $(FORMAL_BUILD)/sched_pkg/wk_pkg.sv);; esac; \
	  BUILD=$(CURDIR)/$(BUILD) TIMEOUT=$(MUTANT_PROOF_TIMEOUT) \
	    PKG=$$pkg dv/mutants/equiv/prove.sh $$row \
	    | tee -a $(BUILD)/mutants/equiv/summary.txt || status=1; \
	done; \
	exit $$status
