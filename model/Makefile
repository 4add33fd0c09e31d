# Murphi models of the credit protocol

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
THREADS ?= 2

# Limit each run to five minutes of CPU time. Wall time on a shared machine
# depends on its load, so it only guards against a hung run.
TIME_LIMIT ?= 300
WALL_LIMIT ?= 1800

RUMUR_FLAGS = --threads $(THREADS) --deadlock-detection stuck --colour off
MODEL_CFLAGS = -O2 -mcx16
MODELS = credit_protocol shared_threshold column_pipeline column_pipeline_rows

# Second pipeline run: two rows sharing class 1, as one full run does not finish in the limit
ROWS_EDIT = s/SECOND_ROW_ACTIVE : false;/SECOND_ROW_ACTIVE : true;/; s/FIRST_ROW_CLASS0 : true;/FIRST_ROW_CLASS0 : false;/

.PHONY: all $(MODELS) clean
.NOTPARALLEL:

all: $(MODELS)
	@echo "model: all models passed"

# Generate the verifier in C
$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	@echo "model: rumur $< -> $@"
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/column_pipeline_rows.c: column_pipeline.m
	@mkdir -p $(BUILD)
	@echo "model: rumur $< (two rows, one class) -> $@"
	sed -e '$(ROWS_EDIT)' $< > $(BUILD)/column_pipeline_rows.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $(BUILD)/column_pipeline_rows.m

# Compile the verifier
$(BUILD)/%.bin: $(BUILD)/%.c
	@echo "model: compiling $@"
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# Run the verifier. A time-out, a violation or a missing verdict fails the target.
$(MODELS): %: $(BUILD)/%.bin
	@echo "model: checking $@ (limit $(TIME_LIMIT) s of CPU time, log $(BUILD)/$@.log)"
	@rm -f $(BUILD)/$@.status; \
	TIMEFORMAT="model: $@ ran for %R s and used %U s user and %S s system CPU time"; \
	time ( ulimit -t $(TIME_LIMIT); \
	  timeout $(WALL_LIMIT) stdbuf -oL $(BUILD)/$@.bin 2>&1 | tee $(BUILD)/$@.log \
	    | grep --line-buffered -E "[0-9]00000 states explored|constraints remaining|cover|error|failed|violated|No error found|states, " ; \
	  echo $${PIPESTATUS[0]} > $(BUILD)/$@.status ); \
	status=$$(cat $(BUILD)/$@.status 2>/dev/null || echo missing); \
	if [ "$$status" = 152 ] || [ "$$status" = 137 ]; then echo "model: $@ FAILED, ran past $(TIME_LIMIT) s of CPU time"; exit 1; fi; \
	if [ "$$status" = 124 ]; then echo "model: $@ FAILED, did not finish in $(WALL_LIMIT) s"; exit 1; fi; \
	if [ "$$status" != 0 ]; then echo "model: $@ FAILED (exit $$status), trace in $(BUILD)/$@.log"; exit 1; fi; \
	if ! grep -q "No error found" $(BUILD)/$@.log; then echo "model: $@ FAILED, no verdict in the log"; exit 1; fi; \
	echo "model: $@ passed"

clean:
	rm -rf $(BUILD)
