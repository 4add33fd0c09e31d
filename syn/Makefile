# Lint and elaboration of the Memmingen-CICQ RTL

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

.PHONY: lint elab

# Lint every size, then the checkers at the small size, and fail at the end
# on any finding
lint: | $(BUILD)
	@cd $(ROOT); status=0; \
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
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; else echo "lint: passed"; fi; \
	exit $$status

# Elaborate in Yosys and fail on any latch, loop, undriven or multiply driven
# net. The small build is elaborated whole. The full-size build is split in
# two, the top with every column as a black box and one column alone, because
# read_slang flattens the design and 1,024 crosspoints take too long in one run.
ELAB_RUNS := small:mcq_top:$(SMALL_SIZE): \
	full_top:mcq_top:$(FULL_SIZE):--blackboxed-module=mcq_column \
	full_column:mcq_column:$(FULL_SIZE):

elab: | $(BUILD)
	@cd $(ROOT); status=0; \
	for run in $(ELAB_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; top=$${rest%%:*}; rest=$${rest#*:}; \
	  ports=$${rest%%:*}; options=$${rest#*:}; log=$(BUILD)/elab_$$name.log; \
	  echo "elab: $$top, NUM_PORTS=$$ports $$options, log in $$log"; \
	  $(YOSYS) -q -l $$log \
	    -p "read_slang $$options -f $(DESIGN_FILES) --top $$top -D MCQ_NUM_PORTS=$$ports; hierarchy -check -top $$top; script syn/elab.ys" \
	    >/dev/null 2>&1 || status=1; \
	  grep -E '^(Warning|ERROR)' $$log | sed -E 's/ ?\[[0-9]+\]:?$$//' | sort | uniq -c | head -20; \
	  grep -qE '^(Warning|ERROR)' $$log && status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "elab: FAILED"; else echo "elab: passed"; fi; \
	exit $$status

$(BUILD):
	mkdir -p $@
