# Lint, elaboration and synthesis of the Memmingen-CICQ RTL

ROOT := $(abspath ..)
BUILD := $(ROOT)/build/syn
FULL_SIZE ?= 32
SMALL_SIZE ?= 4
SIZES ?= $(FULL_SIZE) $(SMALL_SIZE)
CHECK_SIZE ?= $(SMALL_SIZE)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

DESIGN_FILES := rtl/mcq.f
CHECK_FILES := rtl/check/check.f

# Verilator runs with every warning on, so any warning ends the run. Slang
# runs with its extra warnings and treats them as errors. Waivers live in the
# source next to the line they cover, each with its reason.
# Verilator optimization is turned off because this Verilator runs its whole
# conversion even for --lint-only, and the optimizer doubles the run time
# without adding lint checks. Gate optimization stays on (-fgate) to avoid a
# notice about ordering.
VERILATOR_LINT := $(VERILATOR) --lint-only --quiet -O0 -fgate -Wall --top-module mcq_top
SLANG_LINT := $(SLANG) --quiet --top mcq_top -Wextra -Werror

# The register header must build in a plain C99 program, with each of its
# function-like macros expanded once
HEADER_CHECK := sw/mcq_regs_check.c
HEADER_LINT := $(CC) -std=c99 -Wall -Wextra -Werror -fsyntax-only

.PHONY: lint elab

# Compile the register header, lint every size, then the checkers at the
# small size, and fail at the end on any finding
lint: | $(BUILD)
	@cd $(ROOT); status=0; \
	echo "lint: $(HEADER_LINT) $(HEADER_CHECK)"; \
	$(HEADER_LINT) $(HEADER_CHECK) || status=1; \
	for ports in $(SIZES); do \
	  echo "lint: verilator -Wall, NUM_PORTS=$$ports"; \
	  $(VERILATOR_LINT) +define+MCQ_NUM_PORTS=$$ports -f $(DESIGN_FILES) || status=1; \
	  echo "lint: slang, NUM_PORTS=$$ports"; \
	  $(SLANG_LINT) -D MCQ_NUM_PORTS=$$ports -f $(DESIGN_FILES) || status=1; \
	done; \
	echo "lint: verilator -Wall --assert with checkers, NUM_PORTS=$(CHECK_SIZE)"; \
	$(VERILATOR_LINT) --assert +define+MCQ_NUM_PORTS=$(CHECK_SIZE) -f $(DESIGN_FILES) -f $(CHECK_FILES) || status=1; \
	echo "lint: slang with checkers, NUM_PORTS=$(CHECK_SIZE)"; \
	$(SLANG_LINT) -D MCQ_NUM_PORTS=$(CHECK_SIZE) -f $(DESIGN_FILES) -f $(CHECK_FILES) || status=1; \
	echo "lint: slang with the RAM macros, NUM_PORTS=$(FULL_SIZE)"; \
	$(SLANG_LINT) -D MCQ_NUM_PORTS=$(FULL_SIZE) -D MCQ_RAM_MACROS -f $(DESIGN_FILES) || status=1; \
	echo "lint: slang with checkers and the RAM macros, NUM_PORTS=$(CHECK_SIZE)"; \
	$(SLANG_LINT) -D MCQ_NUM_PORTS=$(CHECK_SIZE) -D MCQ_RAM_MACROS -f $(DESIGN_FILES) -f $(CHECK_FILES) || status=1; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; else echo "lint: passed"; fi; \
	exit $$status

# Elaborate in Yosys and fail on any latch, loop, undriven or multiply driven
# net. The small build is elaborated whole. The full-size build is split in
# two, the top with every column as a black box and one column alone, because
# read_slang flattens the design and 1,024 crosspoints take too long in one run.
# The whole small build is also checked for reset pins that reach any flop
# other than their synchronizers.
ELAB_RUNS := small:mcq_top:$(SMALL_SIZE): \
	full_top:mcq_top:$(FULL_SIZE):--blackboxed-module=mcq_column \
	full_column:mcq_column:$(FULL_SIZE):

elab: | $(BUILD)
	@cd $(ROOT); status=0; \
	for run in $(ELAB_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; top=$${rest%%:*}; rest=$${rest#*:}; \
	  ports=$${rest%%:*}; options=$${rest#*:}; log=$(BUILD)/elab_$$name.log; \
	  extra=""; if [ $$name = small ]; then extra="; script syn/elab_reset.ys"; fi; \
	  echo "elab: $$top, NUM_PORTS=$$ports $$options, log in $$log"; \
	  $(YOSYS) -q -l $$log \
	    -p "read_slang $$options -f $(DESIGN_FILES) --top $$top -D MCQ_NUM_PORTS=$$ports; hierarchy -check -top $$top; script syn/elab.ys$$extra" \
	    >/dev/null 2>&1 || status=1; \
	  grep -E '^(Warning|ERROR)' $$log | sed -E 's/ ?\[[0-9]+\]:?$$//' | sort | uniq -c | head -20; \
	  grep -qE '^(Warning|ERROR)' $$log && status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "elab: FAILED"; else echo "elab: passed"; fi; \
	exit $$status

$(BUILD):
	mkdir -p $@

# Synthesis and timing of the full-size design with the ASAP7 flow. Every
# unit is synthesized once with the other units as black boxes, and then
# timed alone and inside its parents.
FLOW_HOME ?= /opt/orfs/flow
STA ?= sta
SYNTH_SIZE ?= $(FULL_SIZE)
SYNTH_BUILD := $(BUILD)/synth
SYNTH_RESULTS = $(SYNTH_BUILD)/results/asap7/mcq_$(SYNTH_SIZE)
SYNTH_REPORTS = $(SYNTH_BUILD)/timing/mcq_$(SYNTH_SIZE)
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	WORK_HOME=$(SYNTH_BUILD) MCQ_NUM_PORTS=$(SYNTH_SIZE)

# Units present in the RTL, with the units each one contains
UNIT_NAMES := mcq_xpoint mcq_osched mcq_colread mcq_ingress mcq_credit mcq_cfg \
	mcq_contain mcq_stats mcq_column mcq_port mcq_top
UNITS := $(foreach unit,$(UNIT_NAMES),$(if $(wildcard $(ROOT)/rtl/*/$(unit).v),$(unit)))
CHILDREN_mcq_column := mcq_xpoint mcq_osched mcq_colread
CHILDREN_mcq_port := mcq_ingress mcq_credit
CHILDREN_mcq_top := mcq_column mcq_port mcq_cfg mcq_contain mcq_stats

# Units timed, the top last because it is the largest
TIMED_UNITS ?= $(UNITS)

# A unit is timed with its own netlist and the netlists of the units below it,
# except that the column and the port are too large to be read 32 times and
# are timed inside the top with the timing models they wrote.
MODELLED_UNITS := mcq_column mcq_port
subtree = $(1) $(foreach child,$(filter-out $(MODELLED_UNITS),$(filter $(UNITS),$(CHILDREN_$(1)))),$(call subtree,$(child)))
models = $(filter $(MODELLED_UNITS),$(filter $(UNITS),$(CHILDREN_$(1))))

.PHONY: synth synth_netlists
synth: $(foreach unit,$(TIMED_UNITS),$(SYNTH_REPORTS)/$(unit).summary)
	@$(PYTHON) $(ROOT)/syn/summary.py $(SYNTH_RESULTS) $(SYNTH_REPORTS) $(TIMED_UNITS)

synth_netlists: $(foreach unit,$(UNITS),$(SYNTH_RESULTS)/$(unit)/1_2_yosys.v)

# Sources of a unit: its own folder, the folders of the units it contains as
# black boxes, the common blocks and the include file
unit_folders = $(sort $(dir $(foreach unit,$(1) $(CHILDREN_$(1)),$(wildcard $(ROOT)/rtl/*/$(unit).v))))
unit_sources = $(wildcard $(foreach folder,$(call unit_folders,$(1)) $(ROOT)/rtl/common/,$(folder)*.v $(folder)*.f)) \
	$(wildcard $(ROOT)/rtl/include/*.vh) $(ROOT)/rtl/mcq.f

# Synthesize one unit
.SECONDEXPANSION:
$(SYNTH_RESULTS)/%/1_2_yosys.v: $$(call unit_sources,$$*) config.mk
	@mkdir -p $(SYNTH_BUILD)
	@echo "synth: $*, NUM_PORTS=$(SYNTH_SIZE), log in $(SYNTH_BUILD)/logs/asap7/mcq_$(SYNTH_SIZE)/$*"
	@$(ORFS) DESIGN_NAME=$* $@ > $(SYNTH_BUILD)/$*.orfs.log 2>&1 || \
	  { echo "synth: $* FAILED"; tail -20 $(SYNTH_BUILD)/$*.orfs.log; exit 1; }

# Drop the parameters of the unit instances
# Yosys writes the parameters of every black box it keeps, and the OpenSTA
# Verilog reader does not accept them.
$(SYNTH_RESULTS)/%/sta.v: $(SYNTH_RESULTS)/%/1_2_yosys.v
	@awk '/^ *mcq_[a-z_0-9]+ #\($$/ {name = $$1; skip = 1; next} \
	  skip && /^ *\) / {sub(/^ *\) /, "  " name " "); skip = 0} !skip' $< > $@

# Time one unit with its own netlist and those of the units below it
$(SYNTH_REPORTS)/%.summary: $$(foreach unit,$$(call subtree,$$*),$(SYNTH_RESULTS)/$$(unit)/sta.v) \
	  $$(foreach unit,$$(call models,$$*),$(SYNTH_REPORTS)/$$(unit).summary) sta.tcl constraint.sdc
	@mkdir -p $(SYNTH_REPORTS)
	@echo "sta: $* at the slow and fast corners, log in $(SYNTH_REPORTS)/$*.log"
	@UNIT=$* NETLISTS="$(filter %.v,$^)" MODELS="$(foreach unit,$(call models,$*),$(SYNTH_REPORTS)/$(unit))" \
	  WRITE_MODEL=$(if $(filter $*,$(MODELLED_UNITS)),1,0) SDC_FILE=$(ROOT)/syn/constraint.sdc \
	  REPORT_DIR=$(SYNTH_REPORTS) \
	  SLOW_LIBS="$$($(ORFS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  FAST_LIBS="$$($(ORFS) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  $(STA) -no_init -exit sta.tcl > $(SYNTH_REPORTS)/$*.log 2>&1 || \
	  { echo "sta: $* FAILED"; tail -20 $(SYNTH_REPORTS)/$*.log; exit 1; }

# Place and route of every leaf unit at the small size with the same flow
# configuration and constraints. The whole 4-port design is past 40,000 cells,
# so each leaf unit is laid out on its own.
PNR_SIZE ?= $(SMALL_SIZE)
PNR_UNITS ?= mcq_xpoint mcq_osched mcq_colread mcq_ingress mcq_credit mcq_cfg \
	mcq_contain mcq_stats
NUM_CORES ?= $(shell nproc)
OPENROAD ?= openroad
PNR_BUILD := $(ROOT)/build/pnr
PNR_RESULTS = $(PNR_BUILD)/results/asap7/mcq_$(PNR_SIZE)
PNR_REPORTS = $(PNR_BUILD)/reports/asap7/mcq_$(PNR_SIZE)
# The flow runs one step at a time even under make -j, because its rules name
# some outputs of a step (2_1_floorplan.sdc, 5_1_grt.sdc) only as
# prerequisites, and a parallel make reaches them before the step has written
# them and stops with no rule to make them.
PNR_ORFS = $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	WORK_HOME=$(PNR_BUILD) MCQ_NUM_PORTS=$(PNR_SIZE) NUM_CORES=$(NUM_CORES)
PNR_COMMON := $(wildcard $(ROOT)/rtl/common/*.v $(ROOT)/rtl/include/*.vh) constraint.sdc
PNR_VARIABLES := $(filter-out VERILOG_FILES,$(shell sed -n 's/^export \([A-Z_0-9]*\).*/\1/p' config.mk))
PNR_UNIT_VARIABLES := MACRO_PLACEMENT_TCL

.PHONY: pnr pnr_runs

# Keep the layouts and settings records
# Both are made through a chain of pattern rules, so make would otherwise
# delete them at the end of the run as intermediate files, and the next run
# would lay out every unit again.
.PRECIOUS: $(PNR_RESULTS)/%/6_final.odb $(PNR_BUILD)/settings/%.txt

# Lay out every unit, carrying on past a failed one, then summarize and fail
# on any miss
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k pnr_runs || status=1; \
	$(PYTHON) $(ROOT)/syn/pnr_summary.py $(PNR_BUILD) mcq_$(PNR_SIZE) $(PNR_UNITS) || status=1; \
	exit $$status

pnr_runs: $(foreach unit,$(PNR_UNITS),$(PNR_REPORTS)/$(unit)/corners.txt)

# Record the flow settings of one unit
# The record is rewritten only when a setting of this unit changes, so that a
# setting added for one unit does not lay out the others again. The source
# list is left out, because the other units are black boxes and the unit's
# own sources are prerequisites of its layout. A setting that only some units
# have is recorded only where it is set, so that adding one leaves the records
# of the other units as they were.
$(PNR_BUILD)/settings/%.txt: config.mk $(wildcard $(ROOT)/syn/pnr_*.tcl)
	@mkdir -p $(dir $@)
	@$(PNR_ORFS) DESIGN_NAME=$* $(addprefix print-,$(PNR_VARIABLES)) \
	  | sed $(foreach name,$(PNR_UNIT_VARIABLES),-e '/^$(name): *$$/d') > $@.tmp
	@for script in $$(sed -n 's/^[A-Z_]*_TCL: //p' $@.tmp); do md5sum $$script; done >> $@.tmp
	@if cmp -s $@.tmp $@; then rm $@.tmp; else mv $@.tmp $@; fi

# Lay out one unit from a clean start
$(PNR_RESULTS)/%/6_final.odb: $$(wildcard $(ROOT)/rtl/$$(subst mcq_,,$$*)/*.v) $(PNR_COMMON) \
	  $(PNR_BUILD)/settings/%.txt
	@mkdir -p $(PNR_BUILD)
	@echo "pnr: $*, NUM_PORTS=$(PNR_SIZE), $(NUM_CORES) cores, log in $(PNR_BUILD)/logs/asap7/mcq_$(PNR_SIZE)/$*"
	@$(PNR_ORFS) DESIGN_NAME=$* clean_all > $(PNR_BUILD)/$*.orfs.log 2>&1
	@$(PNR_ORFS) DESIGN_NAME=$* finish >> $(PNR_BUILD)/$*.orfs.log 2>&1 || \
	  { echo "pnr: $* FAILED"; tail -20 $(PNR_BUILD)/$*.orfs.log; exit 1; }

# Time one routed unit at the slow and fast corners and count its unrouted nets
$(PNR_REPORTS)/%/corners.txt: $(PNR_RESULTS)/%/6_final.odb pnr_sta.tcl
	@echo "pnr: timing $* at the slow and fast corners, log in $(PNR_REPORTS)/$*/corners.log"
	@UNIT=$* RESULTS=$(PNR_RESULTS)/$* FIGURES=$@.tmp \
	  WC_LIBS="$$($(PNR_ORFS) DESIGN_NAME=$* print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  BC_LIBS="$$($(PNR_ORFS) DESIGN_NAME=$* print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  $(OPENROAD) -no_init -exit pnr_sta.tcl > $(PNR_REPORTS)/$*/corners.log 2>&1 || \
	  { echo "pnr: timing $* FAILED"; tail -20 $(PNR_REPORTS)/$*/corners.log; exit 1; }
	@mv $@.tmp $@

# Gate-level simulation of the small build
# The netlists of make synth at the small size are read together, so every
# unit is simulated as it was synthesized.
GATE_SIZE ?= $(SMALL_SIZE)
GATE_NETLISTS = $(foreach unit,$(UNITS),$(BUILD)/synth/results/asap7/mcq_$(GATE_SIZE)/$(unit)/sta.v)

.PHONY: gate gate_netlists
gate: gate_netlists
	@cd $(ROOT) && $(PYTHON) dv/env/gate.py --ports $(GATE_SIZE) --flow-home $(FLOW_HOME) \
	  --build-dir $(ROOT)/build/gate $(GATE_NETLISTS)

gate_netlists:
	@$(MAKE) --no-print-directory SYNTH_SIZE=$(GATE_SIZE) $(GATE_NETLISTS)
