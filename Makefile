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
KNOWN       := dv/known_failures.txt
FORMAL_SVA  := formal/gsl_formal_sva.sv
test_list    = $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' $(1) 2>/dev/null | awk '{print $$1 "@" $$2}')
TOP_TESTS   := $(call test_list,dv/top/tests.txt)
PARTNER_TESTS := $(call test_list,dv/partner/tests.txt)

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-units test-top test-partner formal mutants model synth clean

all: lint elab test

# Lint the shipped build and check the format of every SystemVerilog file
FORMAT_FILES := $(shell git ls-files '*.sv' '*.svh' 2>/dev/null || find rtl dv formal -name '*.sv' -o -name '*.svh')

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/gsl_lint.vlt -f $(RTL_F) -f rtl/macros.f --top-module $(TOP)
	@echo "lint-verilator: clean"

lint-slang:
	slang -q --top $(TOP) -f $(RTL_F) -f rtl/macros.f
	@echo "lint-slang: clean"

lint-format:
	@status=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --flagfile=verible-format.flags --verify $$f > /dev/null 2>&1 \
	    || { echo "lint-format: $$f is not in the project format"; status=1; }; \
	done; exit $$status
	@echo "lint-format: clean"

# Elaborate in Yosys and check structure
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: clean"

# Unit and top-level tests
test: test-units test-top test-partner
	@echo "test: all passed"

test-units: $(UNITS:%=$(BUILD)/%/pass)

$(BUILD)/%/pass: FORCE
	@mkdir -p $(BUILD)/$*
	@echo "unit $*: building"
	@rm -f $(BUILD)/$*/Vtb_$*.mk $(BUILD)/$*/Vtb_$*
	@$(VERILATOR) $(VSIM_FLAGS) -f dv/unit/$*/files.f dv/unit/$*/tb_$*.sv \
	  --top-module tb_$* -Mdir $(BUILD)/$* > $(BUILD)/$*/build.log 2>&1 \
	  || $(MAKE) -C $(BUILD)/$* -f Vtb_$*.mk >> $(BUILD)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/$*/build.log; echo "unit $*: BUILD FAILED"; exit 1; }
	@echo "unit $*: running"
	@set -o pipefail; $(BUILD)/$*/Vtb_$* $(RUN_FLAGS) +verilator+seed+$$(cat dv/unit/$*/seed 2>/dev/null || echo 1) \
	  2>&1 | tee $(BUILD)/$*/run.log | sed -n '/PASS\|FAIL\|Error\|error\|%/p' | tail -n 40
	@grep -q '^PASS' $(BUILD)/$*/run.log || { echo "unit $*: FAILED"; exit 1; }
	@touch $@

# Top-level suites: back to back, and against the link partner
test-top: $(TOP_TESTS:%=$(BUILD)/top/%.pass)
test-partner: $(PARTNER_TESTS:%=$(BUILD)/partner/%.pass)

# Build one top-level suite. Every C++ build is retried once, because GCC 12
# has crashed here with an internal compiler error under load. The old makefile
# and binary are removed first, so a Verilator error can never rerun a stale build.
define build_suite
	@mkdir -p $(BUILD)/$(1)
	@echo "$(1): building"
	@rm -f $(BUILD)/$(1)/V$(2).mk $(BUILD)/$(1)/V$(2)
	@$(VERILATOR) $(VSIM_FLAGS) $(3) -f $(RTL_F) -f rtl/macros.f $(FORMAL_SVA) -f dv/$(1)/files.f \
	  --top-module $(2) -Mdir $(BUILD)/$(1) > $(BUILD)/$(1)/build.log 2>&1 \
	  || $(MAKE) -C $(BUILD)/$(1) -f V$(2).mk >> $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/$(1)/build.log; echo "$(1): BUILD FAILED"; exit 1; }
endef

# The back-to-back suite shortens the broadcast time unit and stamp, so a stamp wraps in
# 65,536 cycles and the saturation test stays short. A 12-bit stamp is the narrowest that
# still takes the reset value of bc_timeout. The partner suite keeps the defaults.
TOP_PARAMS  := -GBC_TIME_UNIT=16 -GBC_STAMP_W=12

$(BUILD)/top/Vtb_b2b: FORCE
	$(call build_suite,top,tb_b2b,$(TOP_PARAMS))

$(BUILD)/partner/Vtb_partner: FORCE
	$(call build_suite,partner,tb_partner)

# Run one test; a test named in the known-failures list is reported, not failed
define run_test
	@name=$$(echo $(2) | cut -d@ -f1); seed=$$(echo $(2) | cut -d@ -f2); log=$(BUILD)/$(1)/$(2).log; \
	  echo "$(1) $$name (seed $$seed): running"; \
	  timeout 600 $(BUILD)/$(1)/$(3) $(RUN_FLAGS) +TEST=$$name +verilator+seed+$$seed > $$log 2>&1; \
	  sed -n '/PASS\|FAIL\|RESULT\|Error\|%/p' $$log | tail -n 20; \
	  known=$$(awk -v t=$$name '$$1 == t { $$1 = ""; print }' $(KNOWN)); \
	  if grep -q "^PASS $$name" $$log; then \
	    if [ -n "$$known" ]; then echo "$(1) $$name: passes now, take it off the known failures"; exit 1; fi; \
	  elif [ -n "$$known" ]; then echo "$(1) $$name: KNOWN FAILURE,$$known"; \
	  else echo "$(1) $$name: FAILED"; exit 1; fi
	@touch $@
endef

$(BUILD)/top/%.pass: $(BUILD)/top/Vtb_b2b
	$(call run_test,top,$*,Vtb_b2b)

$(BUILD)/partner/%.pass: $(BUILD)/partner/Vtb_partner
	$(call run_test,partner,$*,Vtb_partner)

# SymbiYosys proofs
formal:
	$(MAKE) -C formal

# Mutants, each against its unit test
mutants:
	JOBS=$(JOBS) dv/mutants/run.sh

# Synthesis and timing of the full design, outside CI
SYNTH_WORK  := $(CURDIR)/$(BUILD)/synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: set FLOW_HOME to the OpenROAD flow folder"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	$(MAKE) -C $(SYNTH_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  PROJECT_DIR=$(CURDIR) WORK_HOME=$(SYNTH_WORK) synth
	SYNTH_RESULTS=$(SYNTH_WORK)/results/asap7/gsl_top/base FLOW_HOME=$(FLOW_HOME) \
	  sta -no_init -exit syn/sta.tcl | tee $(SYNTH_WORK)/sta.log
	@grep -q 'worst setup slack' $(SYNTH_WORK)/sta.log || { echo "synth: no timing report"; exit 1; }

# Protocol models, outside CI
model:
	$(MAKE) -C model BUILD=$(CURDIR)/$(BUILD)/model

clean:
	rm -rf $(BUILD)

FORCE:
