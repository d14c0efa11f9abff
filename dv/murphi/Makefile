ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD := $(ROOT)/build/murphi
MODELS := bc_messages bc_pipeline bc_remap bc_wake

RUMUR ?= rumur
RUMUR_FLAGS := --deadlock-detection stuck
MODEL_CFLAGS := -O2 -mcx16
TIME_LIMIT ?= 300

.PHONY: all $(MODELS)
.SECONDARY:

all: $(MODELS)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# a model that finds an error, runs out of time or ends without a verdict fails
$(MODELS): %: $(BUILD)/%.bin
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $< > $(BUILD)/$@.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	summary=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(BUILD)/$@.log | tail -1); \
	if [ $$status -eq 0 ] && grep -q 'No error found' $(BUILD)/$@.log; then \
	  echo "PASS $@: $$summary in $$seconds s"; \
	elif [ $$status -eq 124 ]; then \
	  echo "FAIL $@: over $(TIME_LIMIT) s (see $(BUILD)/$@.log)"; exit 1; \
	else \
	  echo "FAIL $@: see $(BUILD)/$@.log"; grep -A2 'error trace for' $(BUILD)/$@.log; exit 1; \
	fi
