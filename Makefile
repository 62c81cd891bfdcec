# Sundowner-AOA build and test

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
JOBS ?= $(shell nproc)
PYTHON ?= python3
export TMPDIR := /tmp

# Shipped builds: file list, top module
BUILDS := sdw:sdw_top sdw_jac8:sdw_jac8_top
LINT_WAIVERS := $(wildcard rtl/lint/*.vlt)
SLANG_ERRORS := -Werror=unassigned-variable -Werror=undriven-port -Werror=multiple-always-assigns

.PHONY: all lint test test-model test-sim coverage elab model formal mutants synth pnr gls gls-reset gls-top gls-units clean ci \
	use-case-1 use-case-1-rtl use-case-1-ci use-case-3 use-case-4 use-case-4-rtl use-case-dual use-case-dual-rtl use-case-hop \
	epoch-wrap stress track-fuzz track-stationary track-walk track-walk-pairs

all: lint test elab

# CI runs its targets side by side; the coverage run is its test run
ci:
	$(PYTHON) scripts/ci.py --jobs $(JOBS) --build $(BUILD)

lint:
	@set -e; for b in $(BUILDS); do \
	  f=$${b%%:*}; t=$${b##*:}; \
	  echo "lint: verilator -Wall $$f ($$t)"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/$$f.f --top-module $$t; \
	  echo "lint: slang $$f ($$t)"; \
	  slang -q -f rtl/$$f.f --top $$t; \
	done; \
	echo "lint: slang sdw with the bound checkers, no implicit nets (a bind to a missing signal fails)"; \
	slang -q --single-unit rtl/lint/sdw_nettype_none.svh -f rtl/sdw.f -f rtl/sdw_check.f --top sdw_top; \
	echo "lint: Verible formatting of rtl/"; \
	for f in $$(find rtl -name '*.sv'); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "lint: $$f is not Verible-formatted"; exit 1; }; \
	done; \
	echo "lint: clean"

test: test-model test-sim

test-model:
	$(PYTHON) -m pytest -q dv/model/tests

test-sim:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS)

# Every case of dv/tests.list with line, branch and cover-point coverage
coverage:
	@rm -rf $(BUILD)/coverage/data $(BUILD)/coverage/report
	@status=0; \
	$(PYTHON) dv/run_tests.py --build $(BUILD)/coverage --jobs $(JOBS) \
	  --coverage $(BUILD)/coverage/data || status=1; \
	$(PYTHON) dv/coverage_report.py --data $(BUILD)/coverage/data \
	  --out $(BUILD)/coverage/report || status=1; \
	exit $$status

elab:
	@mkdir -p $(BUILD)
	@set -e; for b in $(BUILDS); do \
	  f=$${b%%:*}; t=$${b##*:}; \
	  echo "elab: yosys read_slang $$f ($$t)"; \
	  ELAB_FILELIST=rtl/$$f.f ELAB_TOP=$$t yosys -q -l $(BUILD)/elab_$$f.log -c syn/elab.tcl; \
	  echo "elab: slang undriven and multiple-driver analysis $$f"; \
	  slang -q $(SLANG_ERRORS) -f rtl/$$f.f --top $$t; \
	done; echo "elab: clean"

model:
	MODEL_BUILD_DIR=$(BUILD)/murphi bash formal/murphi/run.sh

formal:
	FORMAL_BUILD=$(BUILD)/formal FORMAL_JOBS=$(JOBS) bash formal/run.sh

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS)

# Accuracy of the bit-true model against double-precision MUSIC (outside CI)
use-case-1:
	$(PYTHON) dv/accuracy/use_case_1.py --count $(or $(COUNT),2000) --cte $(or $(CTE),full) \
	  $(if $(SEED_NAME),--seed-name $(SEED_NAME)) --jobs $(JOBS)

use-case-4:
	$(PYTHON) dv/accuracy/use_case_4.py --count $(or $(COUNT),500) --jobs $(JOBS)

# COUNT sets the tags of every population, SEED_NAME changes the draw
use-case-hop:
	$(PYTHON) dv/accuracy/hop_merge.py $(if $(COUNT),--count $(COUNT)) $(if $(SEED_NAME),--seed-name $(SEED_NAME)) \
	  --jobs $(JOBS)

# Use case 1 through the RTL: every record compared with the model, then scored
# TB_OBJ names a folder with a top-level testbench already built, to skip the build
use-case-1-rtl:
	@mkdir -p $(BUILD)/use_case_1
	$(PYTHON) dv/accuracy/use_case_1.py --write-top $(BUILD)/use_case_1/vec --count $(or $(COUNT),200)
ifeq ($(TB_OBJ),)
	verilator --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
	  -CFLAGS -O1 --quiet -j $(JOBS) -f dv/tb/tb.f --top-module tb_top --Mdir $(BUILD)/use_case_1/obj
endif
	set -o pipefail; $(or $(TB_OBJ),$(BUILD)/use_case_1/obj)/Vtb_top +vec_dir=$(BUILD)/use_case_1/vec \
	  +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	  +verilator+coverage+file+$(BUILD)/use_case_1/coverage.dat | tee $(BUILD)/use_case_1/sim.log
	grep -q "TEST PASSED" $(BUILD)/use_case_1/sim.log
	$(PYTHON) dv/accuracy/use_case_1.py --records $(BUILD)/use_case_1/vec/records_out.hex --jobs $(JOBS)

# Use case 4 through the RTL: every record compared with the model, then scored
# Score the records even when the testbench fails, so a record that differs is shown with its peaks
use-case-4-rtl:
	@mkdir -p $(BUILD)/use_case_4
	$(PYTHON) dv/accuracy/use_case_4.py --write-top $(BUILD)/use_case_4/vec --count $(or $(COUNT),500)
	verilator --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
	  -CFLAGS -O1 --quiet -j $(JOBS) -f dv/tb/tb.f --top-module tb_top --Mdir $(BUILD)/use_case_4/obj
	$(BUILD)/use_case_4/obj/Vtb_top +vec_dir=$(BUILD)/use_case_4/vec +seed=4 \
	  +verilator+rand+reset+2 +verilator+seed+4 | tee $(BUILD)/use_case_4/sim.log
	$(PYTHON) dv/accuracy/use_case_4.py --records $(BUILD)/use_case_4/vec/records_out.hex; \
	  score=$$?; grep -q "TEST PASSED" $(BUILD)/use_case_4/sim.log || { echo "FAIL use case 4 testbench"; exit 1; }; \
	  exit $$score

# Dual-polarized accuracy of the bit-true model against MUSIC (outside CI)
# SLOT=2 and REF_POSITION=N measure runs outside the target; ORDER=blocks|alternating|random|balanced picks the sweep order (balanced, the order the interface specification advises, by default)
USE_CASE_DUAL_ARGS = --slot $(or $(SLOT),1) $(if $(REF_POSITION),--ref-position $(REF_POSITION)) \
	$(if $(ORDER),--order $(ORDER)) $(if $(SEED_NAME),--seed-name $(SEED_NAME))

use-case-dual:
	$(PYTHON) dv/accuracy/use_case_dual.py --count $(or $(COUNT),2000) $(USE_CASE_DUAL_ARGS) --jobs $(JOBS)

# Dual-polarized use case through the RTL: every record equal to the model, latency, then the score
# Score the records even when the testbench fails, so a record that differs is shown with its peaks
use-case-dual-rtl:
	@mkdir -p $(BUILD)/use_case_dual
	$(PYTHON) dv/accuracy/use_case_dual.py --write-top $(BUILD)/use_case_dual/vec --count $(or $(COUNT),2000) \
	  $(USE_CASE_DUAL_ARGS)
ifeq ($(TB_OBJ),)
	verilator --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
	  -CFLAGS -O1 --quiet -j $(JOBS) -f dv/tb/tb.f --top-module tb_top --Mdir $(BUILD)/use_case_dual/obj
endif
	$(or $(TB_OBJ),$(BUILD)/use_case_dual/obj)/Vtb_top +vec_dir=$(BUILD)/use_case_dual/vec +seed=5 \
	  +verilator+rand+reset+2 +verilator+seed+5 | tee $(BUILD)/use_case_dual/sim.log
	$(PYTHON) dv/accuracy/use_case_dual.py --records $(BUILD)/use_case_dual/vec/records_out.hex --jobs $(JOBS); \
	  score=$$?; grep -q "TEST PASSED" $(BUILD)/use_case_dual/sim.log || { echo "FAIL use case dual testbench"; exit 1; }; \
	  exit $$score

# Angle tracking targets on the bit-true model (outside CI)
# COUNT sets the packets of the stationary tag or keeps the first COUNT of the walk, SEED_NAME changes the draw
TRACK_ARGS = $(if $(COUNT),--count $(COUNT)) $(if $(SEED_NAME),--seed-name $(SEED_NAME))

track-stationary:
	$(PYTHON) dv/accuracy/track_targets.py stationary $(TRACK_ARGS)

track-walk:
	$(PYTHON) dv/accuracy/track_targets.py walk $(TRACK_ARGS)

track-walk-pairs:
	$(PYTHON) dv/accuracy/track_targets.py walk-pairs $(TRACK_ARGS)

# Use case 1 through the RTL at the fixed CI size
use-case-1-ci:
	$(MAKE) use-case-1-rtl COUNT=$(or $(COUNT),40) BUILD=$(BUILD)/ci

# Use case 3 through the RTL: records, context write-backs, solve interval and latency
use-case-3:
	@mkdir -p $(BUILD)/use_case_3
	$(PYTHON) dv/accuracy/use_case_3.py --out $(BUILD)/use_case_3/vec --count $(or $(COUNT),2000) --late $(or $(LATE),0)
	verilator --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
	  -CFLAGS -O1 --quiet -j $(JOBS) -f dv/tb/tb.f --top-module tb_top --Mdir $(BUILD)/use_case_3/obj
	$(BUILD)/use_case_3/obj/Vtb_top +vec_dir=$(BUILD)/use_case_3/vec +seed=3 \
	  +verilator+rand+reset+2 +verilator+seed+3 | tee $(BUILD)/use_case_3/sim.log
	grep -q "TEST PASSED" $(BUILD)/use_case_3/sim.log

# Epoch wrap from 0xFFFF to 0 through the RTL: 65,536 commits, then the replay (outside CI).
# TRACK=1 runs it with tracking on.
EPOCH_WRAP_CASE = $(if $(filter 1,$(TRACK)),epoch_wrap_track,epoch_wrap)
epoch-wrap:
	@mkdir -p $(BUILD)/epoch_wrap/vec
	$(PYTHON) dv/model/gen_vectors.py --unit top --case $(EPOCH_WRAP_CASE) --seed nominal --out $(BUILD)/epoch_wrap/vec
	verilator --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
	  -CFLAGS -O1 --quiet -j $(JOBS) -f dv/tb/tb.f --top-module tb_top --Mdir $(BUILD)/epoch_wrap/obj
	$(BUILD)/epoch_wrap/obj/Vtb_top +vec_dir=$(BUILD)/epoch_wrap/vec +seed=1 \
	  +verilator+rand+reset+2 +verilator+seed+1 | tee $(BUILD)/epoch_wrap/sim.log
	grep -q "TEST PASSED" $(BUILD)/epoch_wrap/sim.log
	$(PYTHON) dv/accuracy/replay_records.py $(BUILD)/epoch_wrap/vec | tee $(BUILD)/epoch_wrap/replay.log
	grep -q "REPLAY PASSED" $(BUILD)/epoch_wrap/replay.log

# Randomized top-level stress over SEEDS named seeds, at most two at once (outside CI), then the totals.
# TRACK=1 runs the tracked session of each seed (case track_stress_moving): random tracking registers,
# rewritten like the parameters, tag directions that move, and runs of good packets of a few tags.
# HOP=1 adds hopping channel scales to either session (cases stress_hop and track_stress_hop): a scale
# table drawn for every bank, packets on random channels, tags of one or two sources and SPREAD_GAIN
# rewritten like the parameters.
SEEDS ?= 50
STRESS_JOBS ?= 2
STRESS_CASE = $(if $(filter 1,$(TRACK)),track_stress_$(if $(filter 1,$(HOP)),hop,moving),stress$(if $(filter 1,$(HOP)),_hop))
stress:
	@mkdir -p $(BUILD)/stress
	@for n in $$(seq 1 $(SEEDS)); do printf "top $(STRESS_CASE) stress_walk_%03d\n" $$n; done \
	  > $(BUILD)/stress/$(STRESS_CASE).list
	@status=0; \
	$(PYTHON) dv/run_tests.py --list $(BUILD)/stress/$(STRESS_CASE).list --build $(BUILD)/stress \
	  --jobs $(STRESS_JOBS) || status=1; \
	$(PYTHON) dv/accuracy/stress_summary.py --list $(BUILD)/stress/$(STRESS_CASE).list \
	  --build $(BUILD)/stress || status=1; \
	exit $$status

# Random track unit cases against the model over SEEDS named seeds (outside CI): random_registers,
# random_clears and sweep_in_traffic, each with the seeds FUZZ_BASE_001 to FUZZ_BASE_<SEEDS>, two at a time.
# The expected records of every run are then replayed through the independent track reference.
FUZZ_BASE ?= fuzz_walk
FUZZ_JOBS ?= 2
TRACK_FUZZ_CASES := random_registers random_clears sweep_in_traffic
track-fuzz:
	@rm -rf $(BUILD)/track_fuzz/vec
	@mkdir -p $(BUILD)/track_fuzz
	@for n in $$(seq 1 $(SEEDS)); do for c in $(TRACK_FUZZ_CASES); do \
	  printf "track %s %s_%03d\n" $$c $(FUZZ_BASE) $$n; done; done > $(BUILD)/track_fuzz/track_fuzz.list
	@echo "track-fuzz: $(words $(TRACK_FUZZ_CASES)) cases, seeds $(FUZZ_BASE)_001 to $(FUZZ_BASE)_$$(printf %03d $(SEEDS)), logs in $(BUILD)/track_fuzz/log"
	@status=0; \
	$(PYTHON) dv/run_tests.py --list $(BUILD)/track_fuzz/track_fuzz.list --build $(BUILD)/track_fuzz \
	  --jobs $(FUZZ_JOBS) || status=1; \
	echo "track-fuzz: expected records against the independent reference, log in $(BUILD)/track_fuzz/reference.log"; \
	$(PYTHON) dv/model/track_reference_check.py $(BUILD)/track_fuzz/vec/track/* > $(BUILD)/track_fuzz/reference.log || status=1; \
	tail -n 1 $(BUILD)/track_fuzz/reference.log; \
	exit $$status

synth:
	$(MAKE) -C syn synth BUILD=$(BUILD)/synth

pnr:
	$(MAKE) -C syn pnr BUILD=$(BUILD)/pnr

# Gate-level checks of make synth (outside CI): reset from an unknown state on
# every unit netlist and on the glue in Icarus, then single_packet on the
# joined netlist in Verilator
GLS_BUILD := $(BUILD)/gls
GLS_NETLIST := $(BUILD)/synth/top/joined/results/asap7/sdw_top/base/1_2_yosys.v
GLS_JOBS ?= 2
# The bound checkers and cover checkers of rtl/sdw_check.f reach into RTL
# names that the netlist no longer has, so the netlist is built without them
GLS_TB := rtl/common/sdw_pkg.sv rtl/common/sdw_cordic_pkg.sv dv/tb/sdw_tb_axi_mem.sv \
	dv/tb/sdw_tb_ctx_monitor.sv dv/tb/tb_top.sv
# Skip the DFG optimizer of Verilator, which on the jac netlist alone took a
# fifth of the Verilator time and 8% more memory
GLS_VCOMMON := -fno-dfg -Wno-fatal -Wno-lint -Wno-style --quiet \
	--x-assign unique --x-initial unique --timescale 1ns/1ps --output-split 20000 --output-split-cfuncs 2000
GLS_VFLAGS := --cc --exe --main --timing $(GLS_VCOMMON)
# Units of the joined netlist that gls-top builds as libraries of their own.
# A unit whose insides the testbench reads (ctx) stays in the testbench step.
GLS_LIB_UNITS ?= ingest drift cov rvt ctx jac order steer search track sched cfg wr
GLS_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
TIME := /usr/bin/time -v
# Stop a simulator build that grows past GLS_MEMORY GB or runs longer than
# GLS_TIMEOUT seconds, so it fails instead of starving the other jobs of a
# shared machine
GLS_MEMORY ?= 14
GLS_TIMEOUT ?= 7200

# Both halves run, and the target fails if either fails
gls:
	@status=0; \
	$(MAKE) --no-print-directory gls-reset || status=1; \
	$(MAKE) --no-print-directory gls-top || status=1; \
	if [ $$status = 0 ]; then echo "gls: passed"; else echo "gls: FAILED"; fi; \
	exit $$status

gls-reset:
	@test -f $(GLS_NETLIST) || $(MAKE) synth
	@mkdir -p $(GLS_BUILD)
	@echo "gls: reset checks of the unit netlists and the glue in Icarus, logs in $(GLS_BUILD)/reset"
	@$(PYTHON) dv/gls/run_reset.py --synth $(BUILD)/synth --build $(GLS_BUILD) --jobs $(GLS_JOBS) \
	  --memory $(GLS_MEMORY) --timeout $(GLS_TIMEOUT)

gls-top:
	@test -f $(GLS_NETLIST) || $(MAKE) synth
	@head -1 $(GLS_NETLIST) | grep -q "Empty units: none" || \
	  { echo "gls: FAILED, $(GLS_NETLIST) is not a complete netlist: $$(head -1 $(GLS_NETLIST))"; exit 1; }
	@mkdir -p $(GLS_BUILD)
	@if [ $(GLS_BUILD)/sdw_top_cells.v -nt $(GLS_NETLIST) ] && [ $(GLS_BUILD)/sdw_top_cells.v -nt syn/liberty_cells.py ]; then \
	  echo "gls: $(GLS_BUILD)/sdw_top_cells.v is up to date"; \
	else $(MAKE) -C syn gls-cells GLS_NETLIST=$(GLS_NETLIST) GLS_OUT=$(GLS_BUILD)/sdw_top_cells.v; fi
	@status=0; \
	echo "gls: building the top-level testbench on the joined netlist unit by unit, logs in $(GLS_BUILD)/obj"; \
	rm -f $(GLS_BUILD)/obj/top/Vtb_top; \
	$(PYTHON) dv/gls/build_top.py --netlist $(GLS_BUILD)/sdw_top_cells.v --macros dv/gls/sdw_gls_macros.sv \
	  --testbench $(GLS_TB) --units $(GLS_LIB_UNITS) --build $(GLS_BUILD) --jobs $(GLS_JOBS) \
	  --memory $(GLS_MEMORY) --timeout $(GLS_TIMEOUT) --vflags="$(GLS_VCOMMON)" \
	  --top-vflags=-DSDW_CTX_NETLIST --make-flags="$(GLS_CFLAGS)" || { echo "gls: build FAILED"; status=1; }; \
	if [ -x $(GLS_BUILD)/obj/top/Vtb_top ]; then \
	  $(PYTHON) dv/gls/run_gls.py --build $(GLS_BUILD) --case single_packet --seed-name nominal \
	    --timeout $(GLS_TIMEOUT) --memory $(GLS_MEMORY) || status=1; \
	else echo "GLS FAILED top single_packet: no testbench binary"; status=1; fi; \
	exit $$status

# Top-level cases with the netlists of the units in GLS_UNITS inside the RTL of
# the rest, a smaller build than the whole netlist (outside CI). Every case of
# GLS_CASE runs on the one build with the seed named GLS_SEED.
GLS_UNITS ?= ingest ctx
GLS_CASE ?= single_packet
GLS_SEED ?= nominal
GLS_UNITS_BUILD := $(BUILD)/gls_units
GLS_RTL := $(filter-out $(addprefix rtl/units/sdw_,$(addsuffix .sv,$(GLS_UNITS))), \
	$(shell grep -v -e '^\s*$$' -e '^-' rtl/sdw.f))

gls-units:
	@mkdir -p $(GLS_UNITS_BUILD)
	@test=1; for u in $(GLS_UNITS); do \
	  grep -q pass $(BUILD)/synth/$$u.status 2>/dev/null || { echo "gls: no synthesized netlist of $$u, run make synth"; exit 1; }; \
	  netlist=$(BUILD)/synth/$$u/results/asap7/sdw_$$u/base/1_2_yosys.v; out=$(GLS_UNITS_BUILD)/sdw_$${u}_cells.v; \
	  if [ $$out -nt $$netlist ] && [ $$out -nt syn/liberty_cells.py ]; then echo "gls: $$out is up to date"; continue; fi; \
	  $(MAKE) -C syn gls-cells GLS_NETLIST=$$netlist GLS_OUT=$$out GLS_SELF_TEST=$$test || exit 1; \
	  test=0; \
	done
	@status=0; \
	echo "gls: building the top-level testbench with the netlists of $(GLS_UNITS) in the RTL, log in $(GLS_UNITS_BUILD)/build.log"; \
	rm -f $(GLS_UNITS_BUILD)/obj/top/Vtb_top; mkdir -p $(GLS_UNITS_BUILD)/obj/top; \
	limit="timeout $(GLS_TIMEOUT) prlimit --as=$$(( $(GLS_MEMORY) * 1024 * 1024 * 1024 ))"; \
	{ $(TIME) $$limit verilator $(GLS_VFLAGS) -j $(GLS_JOBS) $(if $(filter ctx,$(GLS_UNITS)),-DSDW_CTX_NETLIST) \
	  $(GLS_RTL) dv/gls/sdw_gls_macros.sv $(addprefix $(GLS_UNITS_BUILD)/sdw_,$(addsuffix _cells.v,$(GLS_UNITS))) \
	  dv/tb/sdw_tb_axi_mem.sv dv/tb/sdw_tb_ctx_monitor.sv dv/tb/tb_top.sv --top-module tb_top \
	  --Mdir $(GLS_UNITS_BUILD)/obj/top \
	  && $(TIME) $$limit make -s -C $(GLS_UNITS_BUILD)/obj/top -f Vtb_top.mk -j $(GLS_JOBS) $(GLS_CFLAGS); } \
	  > $(GLS_UNITS_BUILD)/build.log 2>&1 || { echo "gls: build FAILED"; status=1; }; \
	awk '/Elapsed|Maximum resident/ { step = (++n <= 2) ? "verilator" : "C++ compile"; sub(/^[ \t]*/, ""); \
	  print "gls: " step " " $$0 }' $(GLS_UNITS_BUILD)/build.log; \
	for case in $(GLS_CASE); do \
	  if [ -x $(GLS_UNITS_BUILD)/obj/top/Vtb_top ]; then \
	    $(PYTHON) dv/gls/run_gls.py --build $(GLS_UNITS_BUILD) --case $$case --seed-name $(GLS_SEED) \
	      --timeout $(GLS_TIMEOUT) --memory $(GLS_MEMORY) \
	      --design "the netlists of $(GLS_UNITS) in the RTL of sdw_top" || status=1; \
	  else echo "GLS FAILED top $$case $(GLS_SEED): no testbench binary"; status=1; fi; \
	done; \
	if [ $$status = 0 ]; then echo "gls-units: $(GLS_CASE) passed with the netlists of $(GLS_UNITS)"; \
	else echo "gls-units: FAILED with the netlists of $(GLS_UNITS)"; fi; \
	exit $$status

clean:
	rm -rf $(BUILD)
