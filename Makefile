# Grevillea-SLC build and test

SHELL       := /bin/bash
BUILD       := build
RTL_F       := rtl/gsl.f
TOP         := gsl_top
JOBS        ?= 4
VERILATOR   ?= verilator
VSIM_FLAGS  := --binary --timing --assert --x-assign unique --x-initial unique \
               -Wno-fatal -j $(JOBS) -Irtl -CFLAGS -O1
RUN_FLAGS   := +verilator+rand+reset+2

UNITS       := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_TESTS   := $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' dv/top/tests.txt 2>/dev/null | awk '{print $$1 "@" $$2}')

.PHONY: all lint lint-verilator lint-slang elab test test-units test-top mutants model synth clean

all: lint elab test

# Lint the shipped build
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/gsl_lint.vlt -f $(RTL_F) -f rtl/macros.f --top-module $(TOP)
	@echo "lint-verilator: clean"

lint-slang:
	slang -q --top $(TOP) -f $(RTL_F) -f rtl/macros.f
	@echo "lint-slang: clean"

# Elaborate in Yosys and check structure
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: clean"

# Unit and top-level tests
test: test-units test-top
	@echo "test: all passed"

test-units: $(UNITS:%=$(BUILD)/%/pass)

$(BUILD)/%/pass: FORCE
	@mkdir -p $(BUILD)/$*
	@echo "unit $*: building"
	@$(VERILATOR) $(VSIM_FLAGS) -f dv/unit/$*/files.f dv/unit/$*/tb_$*.sv \
	  --top-module tb_$* -Mdir $(BUILD)/$* > $(BUILD)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/$*/build.log; echo "unit $*: BUILD FAILED"; exit 1; }
	@echo "unit $*: running"
	@set -o pipefail; $(BUILD)/$*/Vtb_$* $(RUN_FLAGS) +verilator+seed+$$(cat dv/unit/$*/seed 2>/dev/null || echo 1) \
	  2>&1 | tee $(BUILD)/$*/run.log | sed -n '/PASS\|FAIL\|Error\|error\|%/p' | tail -n 40
	@grep -q '^PASS' $(BUILD)/$*/run.log || { echo "unit $*: FAILED"; exit 1; }
	@touch $@

test-top: $(TOP_TESTS:%=$(BUILD)/top/%.pass)

$(BUILD)/top/Vtb_b2b: FORCE
	@mkdir -p $(BUILD)/top
	@echo "top: building"
	@$(VERILATOR) $(VSIM_FLAGS) -f $(RTL_F) -f rtl/macros.f -f dv/top/files.f --top-module tb_b2b \
	  -Mdir $(BUILD)/top > $(BUILD)/top/build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/top/build.log; echo "top: BUILD FAILED"; exit 1; }

$(BUILD)/top/%.pass: $(BUILD)/top/Vtb_b2b
	@name=$$(echo $* | cut -d@ -f1); seed=$$(echo $* | cut -d@ -f2); \
	  echo "top $$name (seed $$seed): running"; \
	  set -o pipefail; $(BUILD)/top/Vtb_b2b $(RUN_FLAGS) +TEST=$$name +verilator+seed+$$seed 2>&1 \
	  | tee $(BUILD)/top/$*.log | sed -n '/PASS\|FAIL\|RESULT\|Error\|%/p' | tail -n 40; \
	  grep -q "^PASS $$name" $(BUILD)/top/$*.log || { echo "top $$name: FAILED"; exit 1; }
	@touch $@

# Mutants, each against its unit test
mutants:
	JOBS=$(JOBS) dv/mutants/run.sh

# Synthesis and timing of the full design, outside CI
FLOW_HOME   ?= /opt/orfs/flow
SYNTH_WORK  := $(CURDIR)/$(BUILD)/synth

synth:
	@mkdir -p $(SYNTH_WORK)
	$(MAKE) -C $(SYNTH_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  PROJECT_DIR=$(CURDIR) WORK_HOME=$(SYNTH_WORK) synth
	SYNTH_RESULTS=$(SYNTH_WORK)/results/asap7/gsl_top/base FLOW_HOME=$(FLOW_HOME) \
	  sta -no_init -exit syn/sta.tcl | tee $(SYNTH_WORK)/sta.log
	@grep -q 'worst setup slack' $(SYNTH_WORK)/sta.log || { echo "synth: no timing report"; exit 1; }

# Protocol models, outside CI
model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)

FORCE:
