# Protocol models

RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
BUILD := ../build/model
MODELS := gsl_retry_tx_pipe gsl_retry_msg

.PHONY: all clean tools run-gsl_retry_msg run-gsl_retry_tx_pipe
.SECONDARY:

all: $(MODELS:%=run-%)

# Check the tools before generating anything
tools:
	@command -v $(RUMUR) > /dev/null || { echo "FAIL: $(RUMUR) not found (apt package rumur)"; exit 1; }
	@command -v $(CC) > /dev/null || { echo "FAIL: $(CC) not found"; exit 1; }

# Generate the checker
$(BUILD)/%.c: %.m | tools
	@mkdir -p $(BUILD)
	@echo "rumur: generating $@"
	$(RUMUR) --threads $(THREADS) --pack-state off --deadlock-detection stuck --colour off --output $@ $<

# Compile the checker
$(BUILD)/%: $(BUILD)/%.c
	@echo "cc: compiling $@"
	$(CC) -std=gnu11 -O2 -mcx16 -o $@ $< -lpthread

# Run a checker, failing on any error, unhit cover or unproved liveness
run-gsl_retry_msg: $(BUILD)/gsl_retry_msg
	@echo "model: running gsl_retry_msg"
	@./run_checker.sh $< $(BUILD)/gsl_retry_msg.log

run-gsl_retry_tx_pipe: $(BUILD)/gsl_retry_tx_pipe
	@echo "model: running gsl_retry_tx_pipe"
	@./run_checker.sh $< $(BUILD)/gsl_retry_tx_pipe.log

clean:
	rm -rf $(BUILD)
