# Unit testbenches of mcq_xpoint, mcq_osched, mcq_stats, mcq_contain, mcq_cfg, mcq_colread,
# mcq_ingress, the RAM wrapper, and a crosspoint with its column reader

UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO ?= $(abspath $(UNIT_DIR)/../..)
SEED ?= 7

# COVERAGE=1 builds every bench with line and cover-point coverage in its own
# folder, and each run leaves coverage.dat there
COVERAGE ?= 0
RTL_COVERAGE := $(COVERAGE)

# Optimize the model code at -O1 rather than the simulator's -Os, which takes
# more than twice as long to compile the scheduler's evaluation code
OPT_FAST ?= -O1

# Keep cocotb's Python coverage off, because cocotb reads COVERAGE as its
# switch
override COVERAGE :=
export COCOTB_USER_COVERAGE := 0

ifeq ($(RTL_COVERAGE),1)
BUILD ?= $(REPO)/build/unit_cov
else
BUILD ?= $(REPO)/build/unit
endif

ifeq ($(BENCH),)

BENCHES := xpoint xpoint_macros osched stats stats4 contain contain8 cfg colread ingress residence ram_data ram_desc ram_data_macros ram_desc_macros

.PHONY: test list $(BENCHES) clean

test: $(BENCHES)

list:
	@echo $(BENCHES)

# Remove the last results first, because cocotb's sim target removes them
# alongside the run under -j, and a results file that is still there then
# counts as up to date and the bench is skipped
$(BENCHES):
	rm -f $(BUILD)/$@/results.xml
	$(MAKE) -f $(UNIT_DIR)/Makefile BENCH=$@ REPO=$(REPO) BUILD=$(BUILD) SEED=$(SEED) \
	  COVERAGE=$(RTL_COVERAGE) OPT_FAST=$(OPT_FAST)

clean:
	rm -rf $(BUILD)

else

# Read a file list, keeping source files only
flist = $(addprefix $(REPO)/,$(filter %.v %.sv,$(shell cat $(1))))

SOURCES_xpoint := $(call flist,$(REPO)/rtl/common/common.f) \
	$(call flist,$(REPO)/rtl/xpoint/xpoint.f)
CHECKERS_xpoint := mcq_check_arm.sv mcq_ram_1r1w_check.sv mcq_xpoint_check.sv mcq_xpoint_queue_check.sv \
	mcq_xpoint_guard_check.sv mcq_xpoint_cover.sv
SOURCES_osched := $(call flist,$(REPO)/rtl/common/common.f) \
	$(call flist,$(REPO)/rtl/osched/osched.f)
CHECKERS_osched := mcq_check_arm.sv mcq_osched_check.sv mcq_osched_side_check.sv \
	mcq_osched_cmd_check.sv mcq_osched_window_check.sv mcq_osched_cover.sv mcq_osched_class_cover.sv \
	mcq_osched_window_cover.sv
SOURCES_stats := $(call flist,$(REPO)/rtl/stats/stats.f)
CHECKERS_stats := mcq_check_arm.sv mcq_stats_check.sv mcq_stats_port_check.sv \
	mcq_stats_cover.sv
SOURCES_contain := $(call flist,$(REPO)/rtl/contain/contain.f)
CHECKERS_contain := mcq_check_arm.sv mcq_contain_check.sv mcq_contain_cover.sv
PORTS_contain := 4
# The drain unit runs again with two port groups, so a gang switch meets the
# terms of another group
UNIT_contain8 := contain
PORTS_contain8 := 8
SOURCES_cfg := $(call flist,$(REPO)/rtl/cfg/cfg.f)
CHECKERS_cfg := mcq_check_arm.sv mcq_cfg_check.sv mcq_cfg_cover.sv
PORTS_cfg := 8
SOURCES_colread := $(call flist,$(REPO)/rtl/common/common.f) \
	$(call flist,$(REPO)/rtl/colread/colread.f)
CHECKERS_colread := mcq_check_arm.sv mcq_async_fifo_check.sv mcq_colread_check.sv \
	mcq_egress_gap_check.sv
PORTS_colread := 4

# The ingress runs as one group of four lanes in a harness, which gangs them
# or leaves them four ports, at 4 ports
SOURCES_ingress := $(call flist,$(REPO)/rtl/common/common.f) \
	$(call flist,$(REPO)/rtl/ingress/ingress.f) $(REPO)/rtl/top/mcq_reset.v \
	$(UNIT_DIR)/mcq_ingress_tb.sv
CHECKERS_ingress := mcq_check_arm.sv mcq_async_fifo_check.sv mcq_ingress_check.sv \
	mcq_ingress_core_check.sv mcq_ingress_link_check.sv mcq_ingress_cover.sv \
	mcq_ingress_gang_cover.sv
DEFINES_ingress := +define+MCQ_NUM_PORTS=4
TOPLEVEL_ingress := mcq_ingress_tb

# A crosspoint and a column reader run for more than 2^24 core cycles with
# the clocks inside the model, which needs Verilator's timing support. The
# bench binds only the checkers of the residence and the age guard, and its
# model code is optimized, because the other checkers slow the long hold
# about threefold and the crosspoint and column reader benches run them.
SOURCES_residence := $(call flist,$(REPO)/rtl/common/common.f) \
	$(call flist,$(REPO)/rtl/xpoint/xpoint.f) $(call flist,$(REPO)/rtl/colread/colread.f) \
	$(UNIT_DIR)/mcq_residence.sv
CHECKERS_residence := mcq_check_arm.sv mcq_xpoint_check.sv mcq_xpoint_guard_check.sv \
	mcq_colread_check.sv
DEFINES_residence := +define+MCQ_NUM_PORTS=4
OPTIONS_residence := --timing
BUILD_OPT_residence := OPT_FAST=-O2

# The statistics bench runs at the full size and at the small one, where
# the index refusals of ECC_INJECT can be reached
UNIT_stats4 := stats
PORTS_stats := 32
PORTS_stats4 := 4
# The RAM wrapper runs at the widths of the crosspoint's data and descriptor
# RAMs. The macro benches build the wrapper and the crosspoint with the
# register-file macros and the project's model of them.
SOURCES_ram_1r1w := $(REPO)/rtl/common/mcq_ram_1r1w.v $(REPO)/rtl/common/fakeregfile_128x64.v
CHECKERS_ram_1r1w := mcq_ram_1r1w_check.sv
UNIT_xpoint_macros := xpoint

# The crosspoint has no port count of its own, and its queue checker runs in
# builds of up to 8 ports only
DEFINES_xpoint := +define+MCQ_NUM_PORTS=4
DEFINES_xpoint_macros := $(DEFINES_xpoint)
UNIT_ram_data := ram_1r1w
UNIT_ram_desc := ram_1r1w
UNIT_ram_data_macros := ram_1r1w
UNIT_ram_desc_macros := ram_1r1w
define_value = $(shell sed -n 's/^`define MCQ_$(1)  *\([0-9]*\).*/\1/p' $(REPO)/rtl/include/mcq_defs.vh)
WIDTH_ram_data := $(call define_value,RAM_W)
WIDTH_ram_desc := $(shell echo $$(($(call define_value,DESC_W) + $(call define_value,TAG_W))))
WIDTH_ram_data_macros := $(WIDTH_ram_data)
WIDTH_ram_desc_macros := $(WIDTH_ram_desc)

UNIT := $(or $(UNIT_$(BENCH)),$(BENCH))
ifneq ($(PORTS_$(BENCH)),)
COMPILE_ARGS += -GNUM_PORTS=$(PORTS_$(BENCH))
endif
COMPILE_ARGS += $(DEFINES_$(BENCH)) $(OPTIONS_$(BENCH))
ifneq ($(WIDTH_$(BENCH)),)
COMPILE_ARGS += -GWIDTH=$(WIDTH_$(BENCH)) -GDEPTH=128 -GADDR_W=7
endif
ifneq ($(filter %_macros,$(BENCH)),)
COMPILE_ARGS += +define+MCQ_RAM_MACROS
export MCQ_RAM_BUILD := macros
else
export MCQ_RAM_BUILD := behavioral
endif

# Bind every checker of the bench; a missing one fails the build
CHECK_SOURCES := $(addprefix $(REPO)/rtl/check/,$(CHECKERS_$(UNIT)))

SIM := verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := $(or $(TOPLEVEL_$(UNIT)),mcq_$(UNIT))
COCOTB_TEST_MODULES := test_$(UNIT)
COCOTB_RANDOM_SEED := $(SEED)
VERILOG_SOURCES := $(SOURCES_$(UNIT)) $(CHECK_SOURCES)
VERILOG_INCLUDE_DIRS := $(REPO)/rtl/include
SIM_BUILD := $(BUILD)/$(BENCH)
COCOTB_RESULTS_FILE := $(BUILD)/$(BENCH)/results.xml
export PYTHONPATH := $(UNIT_DIR):$(PYTHONPATH)

# Assertions on, random initial state, two build jobs
COMPILE_ARGS += --assert -Wno-fatal -j 2
# Keep every generated file its own compile unit. With -j, Verilator otherwise
# joins them into one file per job, and the scheduler's first file then takes
# most of the build on its own.
COMPILE_ARGS += --output-groups 0
# Compile the model on two jobs, unless a parallel make already shares its
# job slots with this bench
ifeq ($(filter --jobserver%,$(MAKEFLAGS)),)
BUILD_ARGS += -j 2
endif
BUILD_ARGS += $(BUILD_OPT_$(BENCH))
COMPILE_ARGS += --x-assign unique --x-initial unique
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
ifeq ($(RTL_COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user
COCOTB_PLUSARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

endif
