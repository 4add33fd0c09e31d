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

# Modules whose figures are in the README, and the folder of their logs
MEASURE_LOGS ?= measure
MEASURE_TESTS ?= \
	test_classes \
	test_uniform \
	test_permutation \
	test_credit \
	test_latency \
	test_drain

.PHONY: test unit top measure mutants

# Run the unit benches while the top-level models build
test:
	$(MAKE) -j2 unit top

# Run the unit tests, which must exist
unit:
	$(MAKE) -C unit -j $(CORES) test

top:
	$(PYTHON) env/run.py --build-root $(BUILD_DIR) --seed $(SEED) --jobs $(JOBS) \
	  --parallel $(PARALLEL) --logs $(LOGS) $(TOP_TESTS)

# Run the measured figures on full windows, outside CI
measure:
	$(MAKE) top TOP_TESTS="$(MEASURE_TESTS)" LOGS=$(MEASURE_LOGS) WINDOW=20000 WARMUP=2000 \
	  LOSS_CYCLES=6000 SHARE_CYCLES=20000 PROBES=1000 LATENCY_ROUNDS=32 \
	  DRAIN_WINDOW=4000 DRAIN_WARMUP=1000

mutants:
	$(MAKE) -C mutants run
