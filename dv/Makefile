# Memmingen-CICQ verification

PYTHON ?= python3
BUILD_DIR ?= $(abspath ../build/dv)
SEED ?= 1
JOBS ?= 4
PARALLEL ?= 4

# Throughput window in link cycles after warm-up
WINDOW ?= 20000
WARMUP ?= 2000
export MCQ_WINDOW = $(WINDOW)
export MCQ_WARMUP = $(WARMUP)

# Top-level test modules, at 32 ports unless a size follows the name. The
# reset tests also run at 4 ports, where a directed case is easier to follow.
# The review and cut-through tests are directed cases on a few ports, so they
# run at 4 ports only to keep the suite short. The drain tests run at 32 ports,
# because the repartition of one row is measured against 31 loaded rows. The
# containment tests run at both sizes, and the ECC tests at 4 ports, because an
# injected error behaves the same in every crosspoint.
TOP_TESTS ?= \
	test_uniform \
	test_permutation \
	test_credit \
	test_traffic_set \
	test_multicast \
	test_resets \
	test_back_to_back \
	test_errors \
	test_smoke \
	test_drain \
	test_contain \
	test_smoke:4 \
	test_errors:4 \
	test_resets:4 \
	test_review:4 \
	test_drain_cases:4 \
	test_drain_basic:4 \
	test_cut_through:4 \
	test_contain:4 \
	test_ecc:4

.PHONY: test unit top mutants

test: unit top

# Run the unit tests, which must exist
unit:
	$(MAKE) -C unit test

top:
	$(PYTHON) env/run.py --build-root $(BUILD_DIR) --seed $(SEED) --jobs $(JOBS) \
	  --parallel $(PARALLEL) $(TOP_TESTS)

mutants:
	$(MAKE) -C mutants run
