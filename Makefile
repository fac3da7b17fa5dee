# Grevillea-SLC build and test

SHELL       := /bin/bash
BUILD       := build
RTL_F       := rtl/gsl.f
TOP         := gsl_top
JOBS        ?= 4
VERILATOR   ?= verilator
# Every test build counts lines, branches and cover points. The hook file writes the coverage
# of a run that ends in $fatal or a failed assertion, which Verilator itself drops.
COVER_FLAGS := --coverage-line --coverage-user -CFLAGS -DVL_USER_FATAL $(CURDIR)/dv/cover/gsl_cover_exit.cpp
COVER_SVA   := $(wildcard dv/cover/gsl_cover_*.sv)
VSIM_FLAGS  := --binary --timing --assert --x-assign unique --x-initial unique \
               -Wno-fatal -j $(JOBS) -Irtl -CFLAGS -O1 $(COVER_FLAGS)
RUN_FLAGS   := +verilator+rand+reset+2

UNITS       := $(sort $(notdir $(wildcard dv/unit/*)))
KNOWN       := dv/known_failures.txt
FORMAL_SVA  := formal/gsl_formal_sva.sv
test_list    = $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' $(1) 2>/dev/null | awk '{print $$1 "@" $$2}')
TOP_TESTS   := $(call test_list,dv/tests/cases/top_tests.txt)
PARTNER_TESTS := $(call test_list,dv/tests/cases/partner_tests.txt)
NARROW_TESTS := $(call test_list,dv/tests/cases/narrow_tests.txt)
UNIT_SEEDS  := dv/tests/cases/unit_seeds.txt
unit_seed    = $$(awk -v u=$(1) '$$1 == u { print $$2 }' $(UNIT_SEEDS) | grep . || echo 1)

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-units test-top test-partner test-narrow coverage formal mutants model synth pnr gate clean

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
	@command -v verible-verilog-format > /dev/null || { echo "lint-format: verible-verilog-format is missing"; exit 1; }
	@test -n "$(FORMAT_FILES)" || { echo "lint-format: no SystemVerilog files found"; exit 1; }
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
test: test-units test-top test-partner test-narrow
	@echo "test: all passed"

test-units: $(UNITS:%=$(BUILD)/%/pass)

$(BUILD)/%/pass: FORCE
	@mkdir -p $(BUILD)/$*
	@echo "unit $*: building"
	@rm -f $(BUILD)/$*/Vtb_$*.mk $(BUILD)/$*/Vtb_$*
	@$(VERILATOR) $(VSIM_FLAGS) -f dv/unit/$*/files.f $(COVER_SVA) dv/unit/$*/tb_$*.sv \
	  --top-module tb_$* -Mdir $(BUILD)/$* > $(BUILD)/$*/build.log 2>&1 \
	  || $(MAKE) -C $(BUILD)/$* -f Vtb_$*.mk >> $(BUILD)/$*/build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/$*/build.log; echo "unit $*: BUILD FAILED"; exit 1; }
	@echo "unit $*: running"
	@rm -f $(BUILD)/$*/coverage.dat
	@set -o pipefail; $(BUILD)/$*/Vtb_$* $(RUN_FLAGS) +verilator+seed+$(call unit_seed,$*) \
	  +verilator+coverage+file+$(BUILD)/$*/coverage.dat \
	  2>&1 | tee $(BUILD)/$*/run.log | sed -n '/PASS\|FAIL\|Error\|error\|%/p' | tail -n 40
	@grep -q '^PASS' $(BUILD)/$*/run.log || { echo "unit $*: FAILED"; exit 1; }
	@test -s $(BUILD)/$*/coverage.dat || { echo "unit $*: wrote no coverage"; exit 1; }
	@touch $@

# Top-level suites: back to back, and against the link partner
test-top: $(TOP_TESTS:%=$(BUILD)/top/%.pass)
test-partner: $(PARTNER_TESTS:%=$(BUILD)/partner/%.pass)
test-narrow: $(NARROW_TESTS:%=$(BUILD)/narrow/%.pass)

# Build one top-level suite. Every C++ build is retried once, because GCC 12
# has crashed here with an internal compiler error under load. The old makefile
# and binary are removed first, so a Verilator error can never rerun a stale build.
define build_suite
	@mkdir -p $(BUILD)/$(1)
	@echo "$(1): building"
	@rm -f $(BUILD)/$(1)/V$(2).mk $(BUILD)/$(1)/V$(2)
	@$(VERILATOR) $(VSIM_FLAGS) $(3) $(if $(5),-MAKEFLAGS "$(5)") -f $(RTL_F) -f rtl/macros.f $(FORMAL_SVA) $(COVER_SVA) \
	  -f dv/$(or $(4),$(1))/files.f --top-module $(2) -Mdir $(BUILD)/$(1) > $(BUILD)/$(1)/build.log 2>&1 \
	  || $(MAKE) -C $(BUILD)/$(1) -f V$(2).mk $(5) >> $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/$(1)/build.log; echo "$(1): BUILD FAILED"; exit 1; }
endef

# The back-to-back suite shortens the broadcast time unit and stamp, so a stamp wraps in
# 65,536 cycles and the saturation test stays short. The narrow suite builds the same bench
# with the smallest unit and stamp the specification allows. The partner suite keeps the
# defaults.
TOP_PARAMS  := -GBC_TIME_UNIT=16 -GBC_STAMP_W=12
NARROW_PARAMS := -GBC_TIME_UNIT=8 -GBC_STAMP_W=10

# Compile the partner bench's initial processes and Verilator's slow-path files at -O0, because
# GCC takes over half an hour at -O1 on the one coroutine that holds every inlined test. At -O0
# GCC refuses the optimized precompiled header, so that file includes the plain one.
PARTNER_MAKE := --eval='Vtb_partner_tb_partner__0.o: private CPPFLAGS += -O0' \
                --eval='Vtb_partner_tb_partner__0.o: private VK_PCH_I_FAST = -include Vtb_partner__pch.h' \
                --eval='%Slow.o %.slow.gch Vtb_partner_vm_classes_Slow_%.o: private CPPFLAGS += -O0'

$(BUILD)/top/Vtb_b2b: FORCE
	$(call build_suite,top,tb_b2b,$(TOP_PARAMS))

$(BUILD)/partner/Vtb_partner: FORCE
	$(call build_suite,partner,tb_partner,,,$(PARTNER_MAKE))

$(BUILD)/narrow/Vtb_b2b: FORCE
	$(call build_suite,narrow,tb_b2b,$(NARROW_PARAMS),top)

# Run one test; a test named in the known-failures list is reported, not failed
define run_test
	@name=$$(echo $(2) | cut -d@ -f1); seed=$$(echo $(2) | cut -d@ -f2); log=$(BUILD)/$(1)/$(2).log; \
	  cov=$(BUILD)/$(1)/$(2).dat; rm -f $$cov; \
	  echo "$(1) $$name (seed $$seed): running"; \
	  timeout 600 $(BUILD)/$(1)/$(3) $(RUN_FLAGS) +TEST=$$name +verilator+seed+$$seed \
	    +verilator+coverage+file+$$cov > $$log 2>&1; \
	  sed -n '/PASS\|FAIL\|RESULT\|Error\|%/p' $$log | tail -n 20; \
	  [ -s $$cov ] || { echo "$(1) $$name: wrote no coverage"; exit 1; }; \
	  known=$$(awk -v t=$$name -v s=$(1)/$$name '$$1 == t || $$1 == s { $$1 = ""; print }' $(KNOWN)); \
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

$(BUILD)/narrow/%.pass: $(BUILD)/narrow/Vtb_b2b
	$(call run_test,narrow,$*,Vtb_b2b)

# Coverage merged over every unit, back-to-back and partner test, checked against the
# exclusions and the cover point list of dv/cover
COVER_DATA  := $(UNITS:%=$(BUILD)/%/coverage.dat) $(TOP_TESTS:%=$(BUILD)/top/%.dat) \
               $(PARTNER_TESTS:%=$(BUILD)/partner/%.dat) $(NARROW_TESTS:%=$(BUILD)/narrow/%.dat)

coverage: test-units test-top test-partner test-narrow
	@mkdir -p $(BUILD)/coverage
	@rm -f $(BUILD)/coverage/merged.dat $(BUILD)/coverage/merged.info
	@for f in $(COVER_DATA); do test -s $$f || { echo "coverage: $$f is missing"; exit 1; }; done
	verilator_coverage --write $(BUILD)/coverage/merged.dat $(COVER_DATA)
	verilator_coverage --write-info $(BUILD)/coverage/merged.info $(BUILD)/coverage/merged.dat
	python3 dv/cover/gsl_cover_check.py --merged $(BUILD)/coverage/merged.dat \
	  --info $(BUILD)/coverage/merged.info --files $(RTL_F) --exclusions dv/cover/exclusions.tsv \
	  --cover-points dv/cover/cover_points.tsv --report $(BUILD)/coverage/report.txt $(COVER_DATA)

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
	  PROJECT_DIR=$(CURDIR) WORK_HOME=$(SYNTH_WORK) UNIT=gsl_top synth
	set -o pipefail; python3 syn/synth_cells.py $(SYNTH_WORK)/reports/asap7/gsl_top/base/synth_stat.txt \
	  | tee $(SYNTH_WORK)/cells.txt
	set -o pipefail; SYNTH_RESULTS=$(SYNTH_WORK)/results/asap7/gsl_top/base FLOW_HOME=$(FLOW_HOME) \
	  sta -no_init -exit syn/sta.tcl | tee $(SYNTH_WORK)/sta.log
	@for part in 'SS worst setup slack' 'SS worst hold slack' 'through paths:' 'SS worst setup slack from other' \
	  'FF worst setup slack' 'FF worst hold slack' 'FF worst setup slack from other'; do \
	  grep -q "$$part" $(SYNTH_WORK)/sta.log || { echo "synth: no '$$part' in the timing report"; exit 1; }; done
	SYNTH_RESULTS=$(SYNTH_WORK)/results/asap7/gsl_top/base FLOW_HOME=$(FLOW_HOME) \
	  BUDGET_DIR=$(SYNTH_WORK)/budgets sta -no_init -exit syn/budget.tcl > $(SYNTH_WORK)/budget.log 2>&1 \
	  || { tail -n 20 $(SYNTH_WORK)/budget.log; echo "synth: port budgets failed"; exit 1; }
	@grep '^budget:' $(SYNTH_WORK)/budget.log

# Layout of one unit (UNIT names its module), outside CI
UNIT        ?= gsl_mac
NUM_CORES   ?= 3
PNR_WORK    := $(CURDIR)/$(BUILD)/pnr/$(UNIT)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: set FLOW_HOME to the OpenROAD flow folder"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@test -s $(SYNTH_WORK)/budgets/$(UNIT).sdc || { echo "pnr: no port budgets for $(UNIT), run make synth first"; exit 1; }
	GSL_PORT_BUDGETS=$(SYNTH_WORK)/budgets $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_DIR=$(CURDIR) WORK_HOME=$(PNR_WORK) \
	  UNIT=$(UNIT) NUM_CORES=$(NUM_CORES) finish
	$(MAKE) -s -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  PROJECT_DIR=$(CURDIR) WORK_HOME=$(PNR_WORK) UNIT=$(UNIT) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report run > $(PNR_WORK)/pnr_report.log 2>&1 \
	  || { tail -n 20 $(PNR_WORK)/pnr_report.log; echo "pnr: report failed"; exit 1; }
	python3 syn/pnr_check.py --unit $(UNIT) --report $(PNR_WORK)/pnr_report.log \
	  --route-log $(PNR_WORK)/logs/asap7/$(UNIT)/base/5_2_route.log

# Gate-level runs of the synthesized block, outside CI: reset from unknown state in Icarus
# with the library's cell models, and a few link partner tests in Verilator on the netlist
# flattened into the logic functions of the cells
GATE_WORK   := $(CURDIR)/$(BUILD)/gate
GATE_CELLS  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LOGIC  := $(foreach group,AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 SIMPLE_RVT_TT_201020,\
                 $(GATE_CELLS)/asap7sc7p5t_$(group).v)
GATE_TESTS  ?= partner_four_lanes@2 partner_one_lane@1 partner_lost_nack@6 partner_reset@10 partner_bcast@21
GATE_JOBS   ?= 3

gate:
	@test -n "$(FLOW_HOME)" || { echo "gate: set FLOW_HOME to the OpenROAD flow folder"; exit 1; }
	@test -s $(SYNTH_WORK)/results/asap7/gsl_top/base/1_2_yosys.v || { echo "gate: no netlist, run make synth first"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "gate: preparing the netlists"
	@GATE_NETLIST=$(SYNTH_WORK)/results/asap7/gsl_top/base/1_2_yosys.v GATE_DIR=$(GATE_WORK) \
	  FLOW_HOME=$(FLOW_HOME) /usr/bin/time -f "gate: netlists took %e s, peak %M KB" \
	  yosys -q -l $(GATE_WORK)/netlist.log -c dv/gate/gate_netlist.tcl \
	  || { tail -n 20 $(GATE_WORK)/netlist.log; echo "gate: netlist preparation failed"; exit 1; }
	@echo "gate: reset from unknown state in Icarus"
	iverilog -g2012 -o $(GATE_WORK)/reset.vvp -s tb_gate_reset dv/gate/tb_gate_reset.sv \
	  $(GATE_WORK)/gsl_top_cells.v rtl/macros/fakeregfile_128x64.sv \
	  $(GATE_LOGIC) $(GATE_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(GATE_CELLS)/empty.v \
	  > $(GATE_WORK)/reset_build.log 2>&1 \
	  || { tail -n 20 $(GATE_WORK)/reset_build.log; echo "gate: reset bench build failed"; exit 1; }
	@set -o pipefail; /usr/bin/time -f "gate: reset run took %e s" vvp -n $(GATE_WORK)/reset.vvp 2>&1 \
	  | tee $(GATE_WORK)/reset.log | grep -v '^FAIL cycle' ; grep -m 5 '^FAIL cycle' $(GATE_WORK)/reset.log; \
	  known=$$(awk '$$1 == "gate_reset" { $$1 = ""; print }' $(KNOWN)); \
	  if grep -q '^PASS gate_reset' $(GATE_WORK)/reset.log; then \
	    if [ -n "$$known" ]; then echo "gate: gate_reset passes now, take it off the known failures"; exit 1; fi; \
	  elif [ -n "$$known" ]; then echo "gate: gate_reset KNOWN FAILURE,$$known"; \
	  else echo "gate: reset from unknown state FAILED"; exit 1; fi
	@echo "gate: building the link partner bench on the flat netlist"
	@rm -f $(GATE_WORK)/partner/Vtb_partner
	@/usr/bin/time -f "gate: Verilator build took %e s, peak %M KB" $(VERILATOR) --binary --timing --assert \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j $(GATE_JOBS) -Irtl -CFLAGS -O1 \
	  +define+GSL_GATE_LEVEL rtl/gsl_pkg.sv rtl/gsl_regs_pkg.sv dv/gate/gsl_top_gate.sv \
	  $(GATE_WORK)/gsl_top_flat.v -f rtl/macros.f -f dv/partner/files.f --top-module tb_partner \
	  -Mdir $(GATE_WORK)/partner > $(GATE_WORK)/partner_build.log 2>&1 \
	  || { tail -c 3000 $(GATE_WORK)/partner_build.log; echo "gate: Verilator build failed"; exit 1; }
	@grep 'gate: Verilator build took' $(GATE_WORK)/partner_build.log
	@status=0; for test in $(GATE_TESTS); do \
	  name=$${test%@*}; seed=$${test#*@}; log=$(GATE_WORK)/$$test.log; \
	  echo "gate: running $$name (seed $$seed) on the netlist"; \
	  /usr/bin/time -f "gate: $$name took %e s, peak %M KB" timeout 3000 $(GATE_WORK)/partner/Vtb_partner \
	    $(RUN_FLAGS) +TEST=$$name +verilator+seed+$$seed 2>&1 | tee $$log \
	    | grep --line-buffered 'progress\|link up\|PASS\|FAIL\|RESULT\|Error\|took'; \
	  grep -q "^PASS $$name" $$log || { echo "gate: $$name FAILED"; status=1; }; \
	done; exit $$status
	@echo "gate: PASS"

# Protocol models, outside CI
model:
	$(MAKE) -C model BUILD=$(CURDIR)/$(BUILD)/model

clean:
	rm -rf $(BUILD)

FORCE:
