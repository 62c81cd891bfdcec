# Synthesis and layout through the OpenROAD flow

ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/syn
NUM_CORES ?= $(shell nproc)
UNITS ?= ingest drift cov rvt ctx order steer search track sched cfg wr
TOP_UNITS ?= ingest drift cov rvt ctx jac order steer search track sched cfg wr
# Blocks laid out by make pnr: the small units whole, the Jacobi array at N = 8
# and the larger units as their largest submodules
PNR_BLOCKS ?= ingest sched wr cfg track jac_dpe jac_ope jac_vpe jac_ctrl order_count order_log2 \
  drift_pick rvt_root2 ctx_lookup steer_sine search_zoom
FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk NUM_CORES=$(NUM_CORES)
BASE = results/asap7/sdw_$(1)/base
JOINED = $(BUILD)/top/joined
export TMPDIR := /tmp

.PHONY: synth synth-join synth-block synth-units gls-cells pnr

# Synthesize every unit, join the netlists under the top and time the whole.
# It fails on a unit that did not build, on a worst slack of a unit run that
# is negative or can't be read, and on a failed join or top timing, which
# includes a negative worst slack of the joined top.
synth: $(addprefix unit-,$(TOP_UNITS))
	@failed=""; for u in $(TOP_UNITS); do \
	  grep -q pass $(BUILD)/$$u.status 2>/dev/null || failed="$$failed $$u"; \
	done; \
	$(MAKE) --no-print-directory synth-join SDW_FAILED="$$failed" || failed="$$failed top"; \
	for u in $(TOP_UNITS); do \
	  grep -h "^summary:" $(BUILD)/$$u.sta.log 2>/dev/null || echo "summary: sdw_$$u none"; \
	done | awk '$$3 == "cells" && $$8 ~ /^-?[0-9]+(\.[0-9]+)?$$/ { \
	    cells += $$4; area += $$6; if (n++ == 0 || $$8 < wns) wns = $$8; \
	    if ($$8 < 0) { print "synth: " $$2 " worst slack " $$8 " ps"; bad = 1 }; next } \
	  { print "synth: no slack for " $$2; bad = 1 } \
	  END { printf "synth: units %d cells, %.1f um^2, least unit slack %.1f ps\n", cells, area, wns; exit bad }' \
	  || failed="$$failed unit-slack"; \
	if [ -n "$$failed" ]; then echo "synth: FAILED:$$failed"; exit 1; fi; \
	echo "synth: sdw_top and every unit passed"

# Synthesize one unit and record whether it passed
unit-%:
	@mkdir -p $(BUILD); rm -f $(BUILD)/$*.status; \
	if $(MAKE) --no-print-directory synth-block SDW_BLOCK=$*; then \
	  echo pass > $(BUILD)/$*.status; else echo fail > $(BUILD)/$*.status; fi

# Join the unit netlists under the glue of sdw_top and time it at the slow corner.
# A unit named in SDW_FAILED is joined as an empty module, so the rest is timed.
# OpenSTA reads the joined netlist as it is, because linking it into the flow's
# database flattens it and took 15 minutes for one unit.
synth-join:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@echo "synth: top glue in $(BUILD)/top"
	@mkdir -p $(BUILD)/top $(JOINED)/$(call BASE,top)
	@$(FLOW) SDW_BLOCK=top WORK_HOME=$(BUILD)/top $(BUILD)/top/$(call BASE,top)/1_2_yosys.v \
	  > $(BUILD)/top.synth.log 2>&1 || { tail -30 $(BUILD)/top.synth.log; echo "synth: top glue FAILED"; exit 1; }
	@args=""; for u in $(TOP_UNITS); do \
	  if echo " $(SDW_FAILED) " | grep -q " $$u "; then \
	    python3 $(ROOT)/syn/unit_stub.py --root $(ROOT) --unit $$u --out $(BUILD)/stub_$$u.v || exit 1; \
	    args="$$args --stub $$u=$(BUILD)/stub_$$u.v"; \
	  else \
	    args="$$args --unit $$u=$(BUILD)/$$u/$(call BASE,$$u)/1_2_yosys.v"; \
	  fi; \
	done; \
	python3 $(ROOT)/syn/join_netlist.py --top $(BUILD)/top/$(call BASE,top)/1_2_yosys.v $$args \
	  --out $(JOINED)/$(call BASE,top)/1_2_yosys.v || exit 1
	@echo "synth: timing sdw_top, log in $(BUILD)/top.sta.log"
	@mkdir -p $(JOINED)/reports
	@SDW_LIBS="$$($(FLOW) SDW_BLOCK=top print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  SDW_NETLIST=$(JOINED)/$(call BASE,top)/1_2_yosys.v SDW_SDC=$(ROOT)/syn/constraint.sdc \
	  SDW_REPORTS=$(JOINED)/reports sta -no_splash -exit $(ROOT)/syn/sta_top.tcl \
	  > $(BUILD)/top.sta.log 2>&1 || { tail -30 $(BUILD)/top.sta.log; echo "synth: top timing FAILED"; exit 1; }
	@grep "^summary:" $(BUILD)/top.sta.log || { echo "synth: top no timing summary"; exit 1; }
	@python3 $(ROOT)/syn/unit_slack.py $(JOINED)/reports/synth_endpoints.rpt --summary $(BUILD)/top.sta.log

# Check the cell generator on a few cells, then write the netlist with every
# cell replaced by its function from the slow-corner Liberty files
GLS_SELF_TEST ?= 1
GLS_CELL_TESTS = AO21x1 OAI22x1 XOR2x2 MAJx2 A2O1A1O1Ixp25 DFFASRHQNx1 DFFHQNx1 DFFLQx4 DHLx1 SDFHx1 TIEHIx1
gls-cells:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@test -n "$(GLS_NETLIST)" -a -n "$(GLS_OUT)" || { echo "gls: GLS_NETLIST and GLS_OUT must be given"; exit 1; }
	@mkdir -p $(dir $(GLS_OUT))
	@libs="$$($(FLOW) SDW_BLOCK=top print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' | tr ' ' '\n' | grep -v fakeram)"; \
	test -n "$$libs" || { echo "gls: no Liberty files from the flow"; exit 1; }; \
	if [ "$(GLS_SELF_TEST)" != 0 ]; then \
	  python3 $(ROOT)/syn/liberty_cells.py --liberty $$libs --work $(dir $(GLS_OUT))cell_tests \
	    --self-test $(addsuffix _ASAP7_75t_R,$(GLS_CELL_TESTS)) || exit 1; \
	fi; \
	python3 $(ROOT)/syn/liberty_cells.py --liberty $$libs --inline $(GLS_NETLIST) $(GLS_OUT)

# Synthesize one block and time it at the slow corner
synth-block:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@echo "synth: $(SDW_BLOCK) in $(BUILD)/$(SDW_BLOCK)"
	@mkdir -p $(BUILD)
	@$(FLOW) SDW_BLOCK=$(SDW_BLOCK) WORK_HOME=$(BUILD)/$(SDW_BLOCK) synth > $(BUILD)/$(SDW_BLOCK).synth.log 2>&1 \
	  || { tail -30 $(BUILD)/$(SDW_BLOCK).synth.log; echo "synth: $(SDW_BLOCK) FAILED"; exit 1; }
	@log=$(BUILD)/$(SDW_BLOCK).sta.log; netlist=$(BUILD)/$(SDW_BLOCK)/$(call BASE,$(SDW_BLOCK))/1_2_yosys.v; \
	if [ $$log -nt $$netlist ] && [ $$log -nt $(ROOT)/syn/constraint.sdc ] && [ $$log -nt $(ROOT)/syn/sta_synth.tcl ] && grep -q "^summary:" $$log; then \
	  echo "synth: $(SDW_BLOCK) timing is up to date"; \
	else \
	  $(FLOW) SDW_BLOCK=$(SDW_BLOCK) WORK_HOME=$(BUILD)/$(SDW_BLOCK) run RUN_SCRIPT=$(ROOT)/syn/sta_synth.tcl \
	    > $$log 2>&1 || { tail -30 $$log; exit 1; }; \
	fi
	@grep "^summary:" $(BUILD)/$(SDW_BLOCK).sta.log || { echo "synth: $(SDW_BLOCK) no timing summary"; exit 1; }
	@python3 $(ROOT)/syn/unit_cells.py $(BUILD)/$(SDW_BLOCK)/reports/asap7/sdw_$(SDW_BLOCK)/base/synth_stat.txt \
	  > $(BUILD)/$(SDW_BLOCK).cells.txt; status=$$?; cat $(BUILD)/$(SDW_BLOCK).cells.txt; exit $$status

# Print the cells of a synthesized block by submodule
cells-%:
	@cat $(BUILD)/$*.cells.txt

# Synthesize every unit alone, going on past a failing one
synth-units:
	@mkdir -p $(BUILD); failed=""; \
	for u in $(UNITS); do \
	  $(MAKE) --no-print-directory synth-block SDW_BLOCK=$$u || failed="$$failed $$u"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units: FAILED:$$failed"; exit 1; fi; echo "synth-units: all passed"

# Place and route every block, time it at both corners and check the figures.
# The summaries of the last run are removed first, so a block whose flow fails
# is reported as failed instead of with old figures. A block given its own
# tree latency by config.mk is checked against that figure.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD); for b in $(PNR_BLOCKS); do \
	  echo "pnr: $$b in $(BUILD)/$$b, log in $(BUILD)/$$b.pnr.log"; \
	  rm -f $(BUILD)/$$b/reports/asap7/sdw_$$b/base/route_summary.rpt \
	    $(BUILD)/$$b/reports/asap7/sdw_$$b/base/route_latency.rpt; \
	  { $(FLOW) SDW_BLOCK=$$b WORK_HOME=$(BUILD)/$$b finish \
	    && $(FLOW) SDW_BLOCK=$$b WORK_HOME=$(BUILD)/$$b run RUN_SCRIPT=$(ROOT)/syn/sta_route.tcl; } \
	    > $(BUILD)/$$b.pnr.log 2>&1 || echo "pnr: $$b flow FAILED"; \
	  grep "^summary:" $(BUILD)/$$b.pnr.log || true; \
	done
	@budgets=""; for b in $(PNR_BLOCKS); do \
	  latency=$$($(FLOW) SDW_BLOCK=$$b print-SDW_TREE_LATENCY | sed -n 's/^SDW_TREE_LATENCY: *//p'); \
	  if [ -n "$$latency" ]; then budgets="$$budgets --budget $$b=$$latency"; fi; \
	done; \
	python3 $(ROOT)/syn/pnr_report.py --build $(BUILD) --sdc $(ROOT)/syn/constraint.sdc $$budgets $(PNR_BLOCKS)
