# Memmingen-CICQ verification

PYTHON ?= python3
BUILD_DIR ?= $(abspath ../build/dv)
SEED ?= 1
JOBS ?= 2

# Throughput window in link cycles after warm-up
WINDOW ?= 20000
WARMUP ?= 2000
export MCQ_WINDOW = $(WINDOW)
export MCQ_WARMUP = $(WARMUP)

TOP_TESTS ?= \
	test_smoke:4 \
	test_smoke:32 \
	test_traffic_set \
	test_multicast \
	test_back_to_back \
	test_errors \
	test_errors:4 \
	test_credit \
	test_resets \
	test_throughput

.PHONY: test unit top mutants

test: unit top

# Run the unit tests, which must exist
unit:
	$(MAKE) -C unit test

top:
	$(PYTHON) env/run.py --build-root $(BUILD_DIR) --seed $(SEED) --jobs $(JOBS) $(TOP_TESTS)

mutants:
	$(MAKE) -C mutants run
