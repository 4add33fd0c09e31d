# Murphi models of the credit protocol

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
TIME_LIMIT ?= 300

RUMUR_FLAGS = --threads $(THREADS) --deadlock-detection stuck --colour off
MODEL_CFLAGS = -O2 -mcx16
MODELS = credit_protocol column_pipeline column_pipeline_rows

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

# Run the verifier. A timeout, a violation or a missing verdict fails the target.
$(MODELS): %: $(BUILD)/%.bin
	@echo "model: checking $@ (limit $(TIME_LIMIT) s, log $(BUILD)/$@.log)"
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) stdbuf -oL $(BUILD)/$@.bin 2>&1 | tee $(BUILD)/$@.log \
	  | grep --line-buffered -E "[0-9]00000 states explored|constraints remaining|error|failed|violated|No error found|states, " ; \
	status=$${PIPESTATUS[0]}; \
	end=$$(date +%s); \
	if [ $$status -eq 124 ]; then echo "model: $@ FAILED, did not finish in $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ]; then echo "model: $@ FAILED (exit $$status), trace in $(BUILD)/$@.log"; exit 1; fi; \
	if ! grep -q "No error found" $(BUILD)/$@.log; then echo "model: $@ FAILED, no verdict in the log"; exit 1; fi; \
	echo "model: $@ passed in $$((end - start)) s"

clean:
	rm -rf $(BUILD)
