# Mutant table and runs

PYTHON ?= python3
TIMEOUT ?= 900
JOBS ?= 3

.PHONY: run equiv

# Apply every row of the table to a copy of the tree and run its test
run:
	$(PYTHON) mutate.py run --timeout $(TIMEOUT) --jobs $(JOBS)

# Rerun the eqy proofs of the equivalent rows
equiv:
	$(PYTHON) mutate.py prove --jobs $(JOBS)
