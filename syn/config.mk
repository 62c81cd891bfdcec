# OpenROAD flow configuration for every block

SDW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SDW_BLOCK ?= top

export PLATFORM = asap7
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Map multipliers as Booth arrays and adders with the Brent-Kung scheme of
# Yosys instead of the flow's Kogge-Stone map. A 16x16 multiply drops from
# 3,654 to 1,978 cells at about the same delay, and a 40-bit three-input add
# from 1,126 to 785 cells for about 50 ps more at the slow corner.
export SYNTH_OPERATIONS_ARGS = -booth
export SYNTH_HIERARCHICAL ?= 1
# Map with the area script of ABC, because the speed script spent 8 minutes on
# 100,000 cells and would not finish the full design in an hour
export ABC_AREA ?= 1
export VERILOG_DEFINES = -DSDW_ASAP7
export SDC_FILE = $(SDW_ROOT)/syn/constraint.sdc
export ADDER_MAP_FILE :=

# Source files of the selected block
ifeq ($(SDW_BLOCK),top)
  # Build the top with every unit as a black box. The units are synthesized
  # alone and their netlists are joined under this one before timing.
  export DESIGN_NAME = sdw_top
  SDW_FILES = $(addprefix $(SDW_ROOT)/,$(shell grep -v -e '^\s*$$' -e '^-' $(SDW_ROOT)/rtl/sdw.f))
  SDW_UNITS ?= ingest drift cov rvt ctx jac order steer search track sched cfg wr
  export SYNTH_BLACKBOXES = $(addprefix sdw_,$(SDW_UNITS))
  # Flatten the glue, because the hierarchy pass has no size for a black box
  export SYNTH_HIERARCHICAL = 0
else ifeq ($(SDW_BLOCK),jac8)
  export DESIGN_NAME = sdw_jac8_top
  SDW_FILES = $(addprefix $(SDW_ROOT)/,$(shell grep -v -e '^\s*$$' -e '^-' $(SDW_ROOT)/rtl/sdw_jac8.f))
else
  # Flatten jac and steer before mapping, because ABC run once per element
  # took about a minute each for the 103 elements of jac
  ifneq ($(filter $(SDW_BLOCK),jac steer),)
    export SYNTH_HIERARCHICAL = 0
  endif
  # Take a unit, or one submodule (jac_dpe for sdw_jac_dpe), with the common
  # blocks and the files of its unit (sdw_<unit>.sv and sdw_<unit>_*.sv).
  # The sine table is added too, because steer reads it from outside its prefix.
  export DESIGN_NAME = sdw_$(SDW_BLOCK)
  SDW_UNIT = $(firstword $(subst _, ,$(SDW_BLOCK)))
  SDW_FILES = $(SDW_ROOT)/rtl/common/sdw_pkg.sv $(SDW_ROOT)/rtl/common/sdw_cordic_pkg.sv \
    $(filter-out %_pkg.sv,$(wildcard $(SDW_ROOT)/rtl/common/*.sv)) \
    $(wildcard $(SDW_ROOT)/rtl/units/sdw_$(SDW_UNIT).sv $(SDW_ROOT)/rtl/units/sdw_$(SDW_UNIT)_*.sv) \
    $(SDW_ROOT)/rtl/units/sdw_sine_rom.sv
endif

# Parameters of the submodules laid out alone, as sdw_jac8_top builds them.
# XCHG_SHIFT 15 is the off-diagonal PE with a shift on all four exchange
# paths, the largest of its variants.
SDW_PARAMS_jac_dpe = W 31 SHIFT_W 6
SDW_PARAMS_jac_ope = W 31 SHIFT_W 6 XCHG_SHIFT 15
SDW_PARAMS_jac_vpe = W 25 FRAC 22 SHIFT_W 6 DIAG 0
SDW_PARAMS_jac_ctrl = N 8 SHIFT_W 6 LOAD_BEAT_W 5 COL_W 4
# Submodules of the units over the size laid out whole, with the parameters
# their units give them
SDW_PARAMS_rvt_root2 = IN_W 27
SDW_PARAMS_ctx_lookup = TICK_CYCLES 400 SWEEP_LOG2 30
SDW_PARAMS_steer_sine = TURN_W 22 COSINE 1
export VERILOG_TOP_PARAMS = $(SDW_PARAMS_$(SDW_BLOCK))

export DESIGN_NICKNAME = sdw_$(SDW_BLOCK)
export VERILOG_FILES = $(SDW_FILES)

# Memory macros of the context store, the track store and the calibration banks
SDW_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram_256x128
export ADDITIONAL_LEFS = $(foreach m,$(SDW_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SDW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Corners, slow one first
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# Give the four calibration macros of cfg a 4 um halo. The macro placer sets
# them against the core edge, where a 2 um halo leaves a 1.1 um channel on M2
# that the power grid can't repair (PDN-0179) and a 3 um halo leaves the end
# caps of the rows beside a macro without a VSS strap.
SDW_MACRO_HALO_cfg = 4 4
export MACRO_PLACE_HALO = $(or $(SDW_MACRO_HALO_$(SDW_BLOCK)),2 2)
export GDS_ALLOW_EMPTY = fake.*

# Give ingest a low utilization, because its 3,395 port bits need a die
# perimeter of about 330 um and its logic alone would fill a 28 um square
SDW_UTILIZATION_ingest = 4
# Give sched 40%, because with tracking its 2,348 port bits need a die
# perimeter of 225.4 um, just over that of its die at 45%
SDW_UTILIZATION_sched = 40
# Keep cfg at the common figure despite its 3,850 port bits, because at 20%
# its input hold paths failed by up to 208 ps and hold repair stopped at the
# buffer limit of the resizer
export CORE_UTILIZATION ?= $(or $(SDW_UTILIZATION_$(SDW_BLOCK)),45)
export PLACE_DENSITY ?= 0.55
# Clock insertion delay of the blocks whose own tree is longer than the 150 ps
# of constraint.sdc, a few ps over the tree of their last layout. The ports of
# such a block are timed against its own figure, so hold repair after clock
# tree synthesis meets the output hold of the real tree. The figures of cfg
# and track were set over the estimate after clock tree synthesis of a first
# layout, before either tree had been routed.
SDW_TREE_LATENCY_order_count = 190
SDW_TREE_LATENCY_ctx_lookup = 245
SDW_TREE_LATENCY_cfg = 430
SDW_TREE_LATENCY_sched = 180
SDW_TREE_LATENCY_track = 310
export SDW_TREE_LATENCY ?= $(SDW_TREE_LATENCY_$(SDW_BLOCK))
# Time the hold side of the ports of cfg against one of its own flops (see
# constraint.sdc), so its figure moves only the setup side of its ports. Its
# tree grew from 267 to 418 ps at WC with the two calibration macros of the
# dual banks, as estimated after clock tree synthesis.
SDW_HOLD_REFERENCE_cfg = 1
# Time the hold side of the ports of sched and track against their own flops
# as well. Against io_clock at the slow-corner latency of their own trees,
# hold repair of sched runs into the buffer limit of the resizer and output
# ports of track miss hold at BC.
SDW_HOLD_REFERENCE_sched = 1
SDW_HOLD_REFERENCE_track = 1
export SDW_HOLD_REFERENCE ?= $(SDW_HOLD_REFERENCE_$(SDW_BLOCK))

# Repair hold to 35 ps, because repair works on estimated parasitics and the
# extracted clock tree at BC comes out 11 to 15 ps faster than the estimate,
# which took that much off the output ports of the routed blocks at margin 20
export HOLD_SLACK_MARGIN ?= 35
