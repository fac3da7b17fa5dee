# Grevillea-SLC formal proofs

SHELL     := /bin/bash
ROOT      := ..
VERILATOR ?= verilator

# Take BUILD as the top-level makefile does, relative to the repository
BUILD     ?= build
WORK      := $(abspath $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD)))/formal

# Run two tasks at a time, so the whole set fits the CI budget on two cores
MAKEFLAGS += -j2

# Start the two longest tasks first
PROOFS    := retry_tx.prove mac.cover retry_rx.prove retry_rx.cover mac.prove vc_rx.prove \
             vc_rx.cover retry_tx.cover retry_tx.window bc_filter.prove bc_filter.cover

.PHONY: all lint sim clean FORCE

all: $(PROOFS)
	@echo "formal: every proof passed"

# Run one task of one script, failing on anything but PASS
$(PROOFS): FORCE
	@block=$(firstword $(subst ., ,$@)); task=$(lastword $(subst ., ,$@)); \
	  echo "formal $$block $$task: running"; \
	  start=$$(date +%s); \
	  sby -f -d $(WORK)/$${block}_$$task gsl_$$block.sby $$task > /dev/null 2>&1; rc=$$?; \
	  status=$$(awk '{print $$1}' $(WORK)/$${block}_$$task/status 2>/dev/null); \
	  echo "formal $$block $$task: $${status:-MISSING} in $$(( $$(date +%s) - start )) s"; \
	  [ $$rc -eq 0 ] && [[ $$status == PASS* ]] || \
	    { grep -h 'failed\|unreached\|ERROR\|TIMEOUT' $(WORK)/$${block}_$$task/logfile.txt | tail -n 8; exit 1; }

# Check the bind file against the whole design
lint:
	cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Irtl rtl/gsl_lint.vlt -f rtl/gsl.f -f rtl/macros.f \
	  formal/gsl_formal_sva.sv --top-module gsl_top
	@echo "formal lint: clean"

# Run the concurrent properties in simulation
sim:
	@mkdir -p $(WORK)/sim
	@echo "formal sim: building"
	@cd $(ROOT) && $(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -j 2 -Irtl -CFLAGS -O1 -f formal/sim/files.f formal/sim/tb_formal_sva.sv \
	  --top-module tb_formal_sva -Mdir $(WORK)/sim > $(WORK)/sim/build.log 2>&1 \
	  || { tail -n 30 $(WORK)/sim/build.log; echo "formal sim: BUILD FAILED"; exit 1; }
	@echo "formal sim: running"
	@set -o pipefail; $(WORK)/sim/Vtb_formal_sva +verilator+rand+reset+2 +verilator+seed+1 2>&1 \
	  | tee $(WORK)/sim/run.log | grep -v '^- '
	@grep -q '^PASS' $(WORK)/sim/run.log || { echo "formal sim: FAILED"; exit 1; }

clean:
	rm -rf $(WORK)

FORCE:
