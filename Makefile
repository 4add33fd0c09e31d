# Memmingen-CICQ build targets

PYTHON ?= python3
export PYTHON
JOBS ?= $(shell nproc)
FORMAL_JOBS ?= $(JOBS)

.PHONY: lint elab test coverage measure seeds model formal synth pnr gate mutants clean

# Run Verilator -Wall and slang on the 32-port and 4-port builds
lint:
	$(MAKE) -C syn lint

# Elaborate in Yosys and look for latches, loops, undriven and multiply driven nets
elab:
	$(MAKE) -C syn elab

# Run the unit and top-level tests
test:
	$(MAKE) -C dv test

# Run the tests of make test on coverage builds and check the coverage
coverage:
	$(MAKE) -C dv coverage

# Measure the README figures on full windows at 32 ports (outside CI)
measure:
	$(MAKE) -C dv measure

# Rerun the random top-level tests at 4 ports on ten more seeds (outside CI)
seeds:
	$(MAKE) -C dv seeds

# Model-check the credit protocol and the column pipeline
model:
	$(MAKE) -C model

# Prove the column invariants with SymbiYosys at 4 ports, the proofs in parallel
formal:
	$(PYTHON) dv/formal/run.py --jobs $(FORMAL_JOBS)

# Synthesize the full-size design with the RAM macros and time every unit
synth:
	$(MAKE) -C syn synth

# Lay out every leaf unit at 4 ports and check routing and timing at both corners
pnr:
	$(MAKE) -C syn pnr

# Simulate the synthesized 4-port netlist from an unknown state
gate:
	$(MAKE) -C syn gate

# Apply the mutant table to copies and run each against its test
mutants:
	$(MAKE) -C dv mutants

clean:
	rm -rf build
