# Synthesis and layout through the OpenROAD flow

ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/syn
NUM_CORES ?= $(shell nproc)
UNITS ?= ingest drift cov rvt ctx order steer search sched cfg wr
PNR_BLOCKS ?= jac8 $(UNITS)
FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk NUM_CORES=$(NUM_CORES)
export TMPDIR := /tmp

.PHONY: synth synth-block synth-units pnr

# Synthesize and time the full design
synth:
	@$(MAKE) --no-print-directory synth-block SDW_BLOCK=top

# Synthesize one block and time it at the slow corner
synth-block:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@echo "synth: $(SDW_BLOCK) in $(BUILD)/$(SDW_BLOCK)"
	@mkdir -p $(BUILD)
	@$(FLOW) SDW_BLOCK=$(SDW_BLOCK) WORK_HOME=$(BUILD)/$(SDW_BLOCK) synth > $(BUILD)/$(SDW_BLOCK).synth.log 2>&1 \
	  || { tail -30 $(BUILD)/$(SDW_BLOCK).synth.log; echo "synth: $(SDW_BLOCK) FAILED"; exit 1; }
	@$(FLOW) SDW_BLOCK=$(SDW_BLOCK) WORK_HOME=$(BUILD)/$(SDW_BLOCK) run RUN_SCRIPT=$(ROOT)/syn/sta_synth.tcl \
	  > $(BUILD)/$(SDW_BLOCK).sta.log 2>&1 || { tail -30 $(BUILD)/$(SDW_BLOCK).sta.log; exit 1; }
	@grep "^summary:" $(BUILD)/$(SDW_BLOCK).sta.log || { echo "synth: $(SDW_BLOCK) no timing summary"; exit 1; }

# Synthesize every unit alone, going on past a failing one
synth-units:
	@mkdir -p $(BUILD); failed=""; \
	for u in $(UNITS); do \
	  $(MAKE) --no-print-directory synth-block SDW_BLOCK=$$u || failed="$$failed $$u"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units: FAILED:$$failed"; exit 1; fi; echo "synth-units: all passed"

# Place and route every block to a routed, timed layout
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@set -e; for b in $(PNR_BLOCKS); do \
	  echo "pnr: $$b in $(BUILD)/$$b"; \
	  $(FLOW) SDW_BLOCK=$$b WORK_HOME=$(BUILD)/$$b finish; \
	  $(FLOW) SDW_BLOCK=$$b WORK_HOME=$(BUILD)/$$b run RUN_SCRIPT=$(ROOT)/syn/sta_route.tcl; \
	done
