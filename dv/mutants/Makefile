# Mutant table and runs

PYTHON ?= python3
TIMEOUT ?= 900
JOBS ?= $(shell nproc)
PROOF_JOBS ?= 2

.PHONY: run equiv

# Apply every row of the table to a copy of the tree and run its test, JOBS
# rows at a time, each equivalence proof on PROOF_JOBS cores
run:
	$(PYTHON) mutate.py run --timeout $(TIMEOUT) --jobs $(JOBS) --proof-jobs $(PROOF_JOBS)

# Rerun the eqy proofs of the equivalent rows
equiv:
	$(PYTHON) mutate.py prove --jobs $(PROOF_JOBS)
