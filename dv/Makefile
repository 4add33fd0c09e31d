# Memmingen-CICQ verification

PYTHON ?= python3
BUILD_DIR ?= $(abspath ../build/dv)
SEED ?= 1
CORES := $(shell nproc)
JOBS ?= $(CORES)
PARALLEL ?= $(CORES)
comma := ,
space := $(subst ,, )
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
PLANE_WINDOW ?= 6000
PLANE_FAULT_CYCLES ?= 1200
export MCQ_PLANE_WINDOW = $(PLANE_WINDOW)
export MCQ_PLANE_FAULT_CYCLES = $(PLANE_FAULT_CYCLES)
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
# against 31 loaded rows, and at 4 ports for coverage of the drain with
# discard. The containment tests run at both sizes, and the ECC tests at 4
# ports, because an injected error behaves the same in every crosspoint. The
# coverage tests run at 4 ports. The register map test runs at 4 ports only,
# because only a build below 32 ports has row, column and port indices to
# refuse. The credit tests run at both sizes, so the sideband rate is checked
# with 4 and with 32 groups a row. The smoke test also runs at 4 ports with
# the RAM wrapper built on the register-file macros (a size ending in m). The
# soak test runs at 4 ports here, and its 32-port run is shorter and left out
# to keep the suite short. The gang tests run at 8 ports, the smallest build
# with a gang beside four ports or two gangs side by side. At 32 ports the
# traffic set and multicast over four gangs beside sixteen ports and over
# eight gangs run as one test per layout, with two packets per input and
# case. The gang smoke test of make gate also runs at 4 ports, where the
# one group is ganged. The gang throughput and latency run at 32 ports under
# make measure. The plane check and source stamping run at 4 ports, and at 8
# ports with group 1 ganged beside four ports, and the traffic set and the
# cut-through pairs run with both on at 32 ports, one packet per input and
# case here and ten under make measure. The plane tests run on two builds of
# several switches, 2 planes of 8 ports (8x2) and 4 planes of 4 ports (4x4).
# The throughput tests run on both, except uniform load on 2 planes, which
# runs under make measure only. Uniform load has a window of its own
# (PLANE_WINDOW), because the reorder makes its short windows noisy. The
# fault tests run on 4 planes, and the header, multicast and commit tests on
# 2 planes. The planes with a gang run on 2 planes of 8 ports, ports 4 to 7
# ganged on both beside four ports, with the flows on WINDOW and uniform load
# on PLANE_WINDOW. The residence tests time every input and output pair at 32
# ports, one permutation of the outputs at a time, and run their gang cases at 8
# ports and the rest at 4 ports. Under make measure they time every pair alone
# in both column modes and add uniform load at 32 ports. The marking tests fill
# held outputs at 4 ports, and their gang case runs at 8 ports. The marking
# tests under load run uniform load and the commit under traffic at 4 ports,
# and incast and the gangs at 8 ports. Under make measure they run uniform load
# at 32 ports on the full window. The latency targets with marking on run at 4
# ports here and at 32 ports under make measure, with every pair and the full
# count of class 0 probes.
TOP_TESTS ?= \
	test_drain \
	test_latency \
	test_uniform \
	test_traffic_set \
	test_plane_set \
	test_permutation \
	test_contain \
	test_credit \
	test_multicast \
	test_resets \
	test_errors \
	test_back_to_back \
	test_smoke \
	test_residence \
	test_gang_set \
	test_gang_traffic:8 \
	test_planes:8x2 \
	test_planes:4x4 \
	test_planes_faults:8x2 \
	test_planes_gang:8x2 \
	test_planes_faults:4x4 \
	test_gang_contain:8 \
	test_gang_commit:8 \
	test_gang_lanes:8 \
	test_gang_egress:8 \
	test_gang_latency:8 \
	test_gang_cases:8 \
	test_gang_review:8 \
	test_gang_settings:8 \
	test_gang_split:8 \
	test_plane_check:8 \
	test_residence:8 \
	test_marking:8 \
	test_marking_load:8 \
	test_gang_smoke:4 \
	test_classes:4 \
	test_plane_check:4 \
	test_residence:4 \
	test_marking:4 \
	test_marking_load:4 \
	test_marking_targets:4 \
	test_soak:4 \
	test_smoke:4 \
	test_errors:4 \
	test_resets:4 \
	test_reset_phase:4 \
	test_review:4 \
	test_drain_cases:4 \
	test_drain_basic:4 \
	test_cut_through:4 \
	test_contain:4 \
	test_ecc:4 \
	test_drain:4 \
	test_coverage_timeout:4 \
	test_coverage_apb:4 \
	test_registers:4 \
	test_credit:4 \
	test_smoke:4m

# Modules whose figures are in the README, and the folder of their logs. The
# containment tests run whole at 32 ports here, with the output held for 10,000
# link cycles, and the one-word bursts send 128 packets from every input. The
# gang latency times every gang-to-gang and gang-to-port pair once per lane
# skew.
MEASURE_LOGS ?= measure
MEASURE_TESTS ?= \
	test_classes \
	test_uniform \
	test_permutation \
	test_credit \
	test_latency \
	test_drain \
	test_contain \
	test_back_to_back \
	test_gang_traffic \
	test_gang_latency \
	test_plane_set \
	test_residence \
	test_marking_load \
	test_marking_targets \
	test_planes:8x2 \
	test_planes:4x4 \
	test_planes_gang:8x2

# Coverage takes the unit benches and the 4-port and 8-port modules on
# instrumented builds and runs the 32-port modules on the plain build, which
# already takes the longest to build and run. The 8-port build is the one that
# gangs ports.
COVER_SIZES ?= 4 8
COVER_LOGS ?= cover
COVER_DIR ?= $(abspath ../build/coverage)
UNIT_COVER_BUILD := $(abspath ../build/unit_cov)
UNIT_BENCHES := $(shell sed -n "s/^BENCHES := //p" unit/Makefile)
COVER_DATA := $(foreach bench,$(UNIT_BENCHES),$(UNIT_COVER_BUILD)/$(bench)/coverage.dat) \
	$(foreach size,$(COVER_SIZES),$(foreach module,$(patsubst %:$(size),%,$(filter %:$(size),$(TOP_TESTS))),\
	$(BUILD_DIR)/p$(size)_cov/$(COVER_LOGS)/$(module)/coverage.dat))

# Random top-level modules rerun on further seeds, and the folder of their logs
SEEDS ?= 2,3,4,5,6,7,8,9,10,11
SEED_TESTS ?= test_uniform:4 test_classes:4 test_drain:4 test_contain:4 test_soak:4
SEED_LOGS ?= seeds


.PHONY: test unit top measure mutants coverage cover_unit cover_top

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
	MCQ_CONTAIN_FULL=1 MCQ_PLANE_FULL=1 MCQ_CONTAIN_CYCLES=1000 MCQ_HOLD_CYCLES=10000 MCQ_TIMEOUT_TICKS=2 \
	  MCQ_BURST_PACKETS=128 MCQ_PLANE_SET_PACKETS=10 MCQ_RES_FULL=1 MCQ_RES_PAIR_ROUNDS=2 \
	  MCQ_RES_PAIRS_ALONE=1 MCQ_MARK_FULL=1 \
	  $(MAKE) top TOP_TESTS="$(MEASURE_TESTS)" LOGS=$(MEASURE_LOGS) WINDOW=20000 WARMUP=2000 \
	  LOSS_CYCLES=6000 SHARE_CYCLES=20000 PROBES=1000 LATENCY_ROUNDS=32 \
	  DRAIN_WINDOW=4000 DRAIN_WARMUP=1000 PLANE_WINDOW=20000

# Rerun the random modules at 4 ports on further seeds, one result line per seed and module
seeds:
	$(PYTHON) env/run.py --build-root $(BUILD_DIR) --seeds $(SEEDS) --jobs $(JOBS) \
	  --parallel $(PARALLEL) --logs $(SEED_LOGS) $(SEED_TESTS)

mutants:
	$(MAKE) -C mutants run

# Run the instrumented unit benches while the top-level models build
cover_unit:
	$(MAKE) -C unit -j $(CORES) test COVERAGE=1 BUILD=$(UNIT_COVER_BUILD)

cover_top:
	$(PYTHON) env/run.py --build-root $(BUILD_DIR) --seed $(SEED) --jobs $(JOBS) \
	  --parallel $(PARALLEL) --logs $(COVER_LOGS) --coverage $(subst $(space),$(comma),$(COVER_SIZES)) \
	  $(TOP_TESTS)

# Run every test of make test, the covered sizes instrumented, then report
# and fail on any failed test, a coverage figure under the limit or a missed
# cover point
coverage:
	@rm -f $(COVER_DATA); status=0; \
	$(MAKE) -j2 cover_unit cover_top || status=1; \
	$(PYTHON) coverage/report.py --out $(COVER_DIR) --data $(COVER_DATA) \
	  --events $(BUILD_DIR)/p*/$(COVER_LOGS)/*/testbench_events.txt || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: a test or the report failed"; fi; \
	exit $$status
