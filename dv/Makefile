# Memmingen-CICQ verification

PYTHON ?= python3
BUILD_DIR ?= $(abspath ../build/dv)
SEED ?= 1
CORES := $(shell nproc)
JOBS ?= $(CORES)
PARALLEL ?= $(CORES)
LOGS ?= run

# Short windows for regression. make measure sets the full windows behind the
# figures in the README, in link cycles unless named otherwise.
WINDOW ?= 3000
WARMUP ?= 1000
LOSS_CYCLES ?= 3000
SHARE_CYCLES ?= 6000
PROBES ?= 300
LATENCY_ROUNDS ?= 8
SWITCH_CYCLES ?= 2000
CLASS_CYCLES ?= 2000
DRAIN_WINDOW ?= 4000
DRAIN_WARMUP ?= 1000
export MCQ_WINDOW = $(WINDOW)
export MCQ_WARMUP = $(WARMUP)
export MCQ_LOSS_CYCLES = $(LOSS_CYCLES)
export MCQ_SHARE_CYCLES = $(SHARE_CYCLES)
export MCQ_PROBES = $(PROBES)
export MCQ_LATENCY_ROUNDS = $(LATENCY_ROUNDS)
export MCQ_SWITCH_CYCLES = $(SWITCH_CYCLES)
export MCQ_CLASS_CYCLES = $(CLASS_CYCLES)
export MCQ_DRAIN_WINDOW = $(DRAIN_WINDOW)
export MCQ_DRAIN_WARMUP = $(DRAIN_WARMUP)

# Top-level test modules, at 32 ports unless a size follows the name, the
# longest first. The class tests run at 4 ports here and at 32 ports under
# make measure. The reset tests also run at 4 ports, where a directed case is
# easier to follow. The review and cut-through tests are directed cases on a
# few ports, so they run at 4 ports only to keep the suite short. The drain
# tests run at 32 ports, because the repartition of one row is measured
# against 31 loaded rows. The containment tests run at both sizes,
# and the ECC tests at 4 ports, because an injected error behaves the same in
# every crosspoint.
TOP_TESTS ?= \
	test_uniform \
	test_permutation \
	test_credit \
	test_latency \
	test_drain \
	test_traffic_set \
	test_multicast \
	test_resets \
	test_back_to_back \
	test_errors \
	test_smoke \
	test_contain \
	test_classes:4 \
	test_smoke:4 \
	test_errors:4 \
	test_resets:4 \
	test_review:4 \
	test_drain_cases:4 \
	test_drain_basic:4 \
	test_cut_through:4 \
	test_contain:4 \
	test_ecc:4

# Modules whose figures are in the README, and the folder of their logs. The
# containment tests run whole at 32 ports here, with the output held for 10,000
# link cycles, and the one-word bursts send 128 packets from every input.
MEASURE_LOGS ?= measure
MEASURE_TESTS ?= \
	test_classes \
	test_uniform \
	test_permutation \
	test_credit \
	test_latency \
	test_drain \
	test_contain \
	test_back_to_back

# Random top-level modules rerun on further seeds, and the folder of their logs
SEEDS ?= 2,3,4,5,6,7,8,9,10,11
SEED_TESTS ?= test_uniform:4 test_classes:4 test_drain:4 test_contain:4
SEED_LOGS ?= seeds

.PHONY: test unit top measure seeds mutants

test: unit top

# Run the unit tests, which must exist
unit:
	$(MAKE) -C unit -j $(CORES) test

top:
	$(PYTHON) env/run.py --build-root $(BUILD_DIR) --seed $(SEED) --jobs $(JOBS) \
	  --parallel $(PARALLEL) --logs $(LOGS) $(TOP_TESTS)

# Run the measured figures on full windows, outside CI
measure:
	MCQ_CONTAIN_FULL=1 MCQ_CONTAIN_CYCLES=1000 MCQ_HOLD_CYCLES=10000 MCQ_TIMEOUT_TICKS=2 \
	  MCQ_BURST_PACKETS=128 \
	  $(MAKE) top TOP_TESTS="$(MEASURE_TESTS)" LOGS=$(MEASURE_LOGS) WINDOW=20000 WARMUP=2000 \
	  LOSS_CYCLES=6000 SHARE_CYCLES=20000 PROBES=1000 LATENCY_ROUNDS=32 \
	  DRAIN_WINDOW=4000 DRAIN_WARMUP=1000

# Rerun the random modules at 4 ports on further seeds, one result line per seed and module
seeds:
	$(PYTHON) env/run.py --build-root $(BUILD_DIR) --seeds $(SEEDS) --jobs $(JOBS) \
	  --parallel $(PARALLEL) --logs $(SEED_LOGS) $(SEED_TESTS)

mutants:
	$(MAKE) -C mutants run
