# Protocol models

RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
BUILD ?= ../build/model
CHECKERS := gsl_retry_tx_pipe gsl_retry_msg_window gsl_retry_msg_resets

# Message model settings. Each is gsl_retry_msg.m with some constants changed and
# the covers of cases it cannot reach left out.
MSG_WINDOW := BUFFER_FRAMES=1 DISTURB_AFTER_INIT_DRAINED=1 ONE_INIT_IN_FLIGHT=1 \
              START_WITH_LINK_UP=1 RESETS=0 LINK_FAULTS=1 INIT_FAULTS=0 \
              drop='reset setting only' drop='not reachable'
MSG_RESETS := SEQ_COUNT=3 SLOTS=1 BUFFER_FRAMES=1 FWD_DEPTH=1 REV_DEPTH=1 \
              drop='window setting only' drop='not reachable'

.PHONY: all clean tools $(CHECKERS:%=run-%)
.SECONDARY:

all: $(CHECKERS:%=run-%)

# Check the tools before generating anything
tools:
	@command -v $(RUMUR) > /dev/null || { echo "FAIL: $(RUMUR) not found (apt package rumur)"; exit 1; }
	@command -v $(CC) > /dev/null || { echo "FAIL: $(CC) not found"; exit 1; }

# Write the message model settings
$(BUILD)/gsl_retry_msg_window.m: gsl_retry_msg.m setting.sh | tools
	@mkdir -p $(BUILD)
	@./setting.sh $< $@ $(MSG_WINDOW)

$(BUILD)/gsl_retry_msg_resets.m: gsl_retry_msg.m setting.sh | tools
	@mkdir -p $(BUILD)
	@./setting.sh $< $@ $(MSG_RESETS)

# Generate the checker
$(BUILD)/%.c: %.m | tools
	@mkdir -p $(BUILD)
	@echo "rumur: generating $@"
	$(RUMUR) --threads $(THREADS) --pack-state off --deadlock-detection stuck --colour off --output $@ $<

$(BUILD)/%.c: $(BUILD)/%.m | tools
	@echo "rumur: generating $@"
	$(RUMUR) --threads $(THREADS) --pack-state off --deadlock-detection stuck --colour off --output $@ $<

# Compile the checker
$(BUILD)/%: $(BUILD)/%.c
	@echo "cc: compiling $@"
	$(CC) -std=gnu11 -O2 -mcx16 -o $@ $< -lpthread

# Run a checker, failing on any error, unhit cover or unproved liveness
$(CHECKERS:%=run-%): run-%: $(BUILD)/% | tools
	@echo "model: running $*"
	@./run_checker.sh $< $(BUILD)/$*.log

clean:
	rm -rf $(BUILD)
