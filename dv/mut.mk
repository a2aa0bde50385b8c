PROOF_ROWS := $(shell awk -F '\t' '!/^\#/ && $$1 != "id" && NF > 0 { print $$1 }' dv/mutants/proofs/proofs.tsv)
PROOF_TARGETS := $(addprefix mutant-proof-,$(PROOF_ROWS))

.PHONY: mutant-proofs $(PROOF_TARGETS)

mutant-proofs: $(PROOF_TARGETS)

$(PROOF_TARGETS): mutant-proof-%:
	dv/mutants/miter.py $*
