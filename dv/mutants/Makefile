# Mutant table and runs

PYTHON ?= python3
TIMEOUT ?= 900

.PHONY: run

# Apply every row of the table to a copy of the tree and run its test
run:
	$(PYTHON) mutate.py run --timeout $(TIMEOUT)
