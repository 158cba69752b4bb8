# OpenROAD flow configuration for nh_smt on ASAP7
export PLATFORM = asap7
export DESIGN_NAME ?= nh_smt
export DESIGN_NICKNAME ?= nh_smt
export NH_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# A unit run reads only the package and its own files, so that a change in
# one unit leaves the other units' netlists up to date
NH_RTL := $(shell cat $(NH_ROOT)/rtl/nh_smt.f)
NH_USES_nh_rob := rtl/nh_ram_1r1w.sv
NH_USES_nh_sched := rtl/nh_age_matrix.sv
NH_USES_nh_sched_half := rtl/nh_age_matrix.sv
NH_USES_nh_sq := rtl/nh_lq_ring.sv
NH_USES_nh_freelist := rtl/nh_refcount.sv
ifeq ($(DESIGN_NAME),nh_smt)
NH_DESIGN_RTL := $(NH_RTL)
else
NH_DESIGN_RTL := $(filter rtl/nh_pkg.sv rtl/$(DESIGN_NAME)% $(NH_USES_$(DESIGN_NAME)),$(NH_RTL))
endif
export VERILOG_FILES = $(addprefix $(NH_ROOT)/,$(NH_DESIGN_RTL)) $(NH_EXTRA_VERILOG)
export VERILOG_DEFINES = -D SYNTHESIS -D NH_ASAP7_MACROS
export SDC_FILE = $(NH_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The 16 x 288-bit checkpoint map arrays are meant as flops: a branch flush
# restores a whole map in one cycle. Everything larger goes to macros.
export SYNTH_MEMORY_MAX_BITS = 8192

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# Keep the unit hierarchy so that ABC maps each module on its own; the flat
# netlist of the whole block takes ABC well over an hour.
export SYNTH_HIERARCHICAL ?= 1

# Layout
# The full block is too large to lay out here, so make pnr takes one unit at a
# time, or the whole block at the proof size (nh_smt_proof).
ifeq ($(DESIGN_NAME),nh_smt_proof)
# The proof-size top needs every unit, not the files of one
NH_DESIGN_RTL := $(shell cat $(NH_ROOT)/rtl/nh_smt.f)
export NH_EXTRA_VERILOG = $(NH_ROOT)/rtl/nh_smt_proof.sv
else ifeq ($(DESIGN_NICKNAME),nh_sched_half_b_proof)
# The scheduler is laid out by its parts. Half A has the default ports of
# nh_sched_half and half B the three of int2, fp and ld1.
export VERILOG_TOP_PARAMS = Cfg nh_pkg::NhCfgProof Ports 3
else ifeq ($(DESIGN_NICKNAME),nh_sched_core)
# The rest of the scheduler: nh_sched with its halves, ready table, port
# binding and per-port booking cut out (syn/core.tcl), so that it holds
# nh_sched's own logic and nh_sched_room. It is laid out at full size,
# because it is 26,545 cells after synthesis, under the 30,000 that this
# machine routes in about an hour.
export SYNTH_CANONICALIZE_TCL = $(NH_ROOT)/syn/core.tcl
export NH_CORE_KEEP = u_room
# The cut leaves it 9,968 port bits, far more than the edge of a die at 40%
# holds, so its die is sized for the pins (see the density block below).
else ifneq ($(filter %_proof,$(DESIGN_NICKNAME)),)
# A unit run named <unit>_proof builds the unit at the proof size
export VERILOG_TOP_PARAMS = Cfg nh_pkg::NhCfgProof
endif

# Boundary budgets of the run, from the joined block (make budget)
export NH_BUDGET_SDC ?= $(wildcard $(NH_ROOT)/syn/budget/$(DESIGN_NICKNAME).sdc)

export TNS_END_PERCENT = 100
# Repair to 20 ps past zero, because the post-route extraction moves slack by
# a few picoseconds from the global-route estimate the repair steps see.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20
# Setup repair steps per call (see syn/pnr_repair.tcl)
export MAX_REPAIR_TIMING_ITER = 300
export PRE_CTS_TCL = $(NH_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(NH_ROOT)/syn/pnr_repair.tcl

# Placement density per run
# The proof-size rename overflowed global routing at 40% utilization and a
# placement density of 0.55. The SB (twice) and the proof-size ROB left more
# than 9,000 violations after the first detailed-route pass at those settings
# and could not finish routing, so they are spread out the same way. nh_mdp,
# with half again as many cells as the SB, is given the same settings, and so
# is nh_lq_proof, which left 6,590 violations after its first pass at 40%.
# The proof-size half A of the scheduler left 15,186 after its first pass and
# 3,828 after its third, and did not finish in the time it had.
ifneq ($(filter nh_rename_proof nh_sb nh_rob_proof nh_mdp nh_lq_proof \
	nh_sched_half_a_proof,$(DESIGN_NICKNAME)),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif
# nh_sched_core has 10,106 port bits, and the pin placer keeps pins two
# tracks apart on M4 and M5. At 5% its die has 9,684 pin slots and at 40% it
# would have about a third of that, so its utilization is set by the pins.
ifeq ($(DESIGN_NICKNAME),nh_sched_core)
export CORE_UTILIZATION = 4
endif
