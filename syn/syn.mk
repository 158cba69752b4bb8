# Synthesis and layout through the OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
UNIT ?= nh_smt
SYN_UNITS := nh_rename nh_freelist nh_rob nh_recover nh_sched nh_replay \
	nh_lq nh_sq nh_sb nh_reconfig nh_regs nh_mdp
# Layout runs cut from a unit, as run:instance in the joined netlist, whose
# boundary figures the joined timing gives for their budgets. The core is the
# instance less every child but u_room (see syn/core.tcl), and the booking is
# one run for its four instances.
SYN_PARTS := nh_sched_half_a_proof:u_sched/u_half_a nh_sched_half_b_proof:u_sched/u_half_b \
	nh_sched_ready:u_sched/u_ready nh_sched_bind:u_sched/u_bind \
	nh_sched_exec:u_sched/gen_exec*.u_exec nh_sched_core:u_sched:u_room
SYN_PART_RUNS := $(foreach part,$(SYN_PARTS),$(firstword $(subst :, ,$(part))))
# The design of a run. <unit>_proof is the unit at the proof size (see the
# layout block of syn/config.mk), nh_smt_proof the proof-size top, the halves
# are nh_sched_half and nh_sched_core is nh_sched with its parts cut out.
SYN_DESIGN = $(strip $(if $(filter nh_smt_proof,$(1)),$(1),$(if \
	$(filter nh_sched_half_%,$(1)),nh_sched_half,$(if \
	$(filter nh_sched_core,$(1)),nh_sched,$(patsubst %_proof,%,$(1))))))
SYN_JOBS ?= $(shell nproc)
SYN_WORK := $(abspath $(BUILD))/syn
ORFS = env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) NH_ROOT=$(CURDIR) \
	NUM_CORES=$(shell nproc)
SYN_NETLIST = $(SYN_WORK)/results/asap7/$(1)/$(2)/1_2_yosys.v
SYN_JOIN = $(foreach u,$(SYN_UNITS),$(call SYN_NETLIST,$(u),base)) $(call SYN_NETLIST,nh_smt,glue)
SYN_TIMING = $(ORFS) DESIGN_NAME=$(call SYN_DESIGN,$(1)) DESIGN_NICKNAME=$(1) \
	RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=nh_timing $(2) run >/dev/null

.PHONY: synth synth-units synth-report synth-glue budget pnr

# The whole block is synthesized bottom-up: every unit on its own and side by
# side, then the top with the units as black boxes, then the netlists joined
# and timed as one. ABC maps one module at a time, so a single run of the
# whole block would take the sum of the units' mapping times.
ifeq ($(UNIT),nh_smt)
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME not found"; exit 1; }
	$(MAKE) --no-print-directory -k -j$(SYN_JOBS) $(addprefix synth-unit-,$(SYN_UNITS)) synth-glue
	$(ORFS) DESIGN_NAME=nh_smt DESIGN_NICKNAME=nh_smt SYNTH_NETLIST_FILES="$(SYN_JOIN)" synth
	$(call SYN_JOINED_TIMING)
	python3 syn/report.py $(SYN_WORK) nh_smt $(SYN_UNITS)
else
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME not found"; exit 1; }
	$(call SYN_RUN,$(UNIT))
	python3 syn/report.py $(SYN_WORK) $(UNIT)
endif

# The joined block is timed with its hierarchy, so that the pins of its
# units and parts keep their names
SYN_JOINED_TIMING = $(call SYN_TIMING,nh_smt,OPENROAD_HIERARCHICAL=1 \
	NH_JOINED_UNITS="$(SYN_UNITS)" NH_JOINED_PARTS="$(SYN_PARTS)")

# The synthesis step does not need the budget file, so it is left out there,
# and syn/timing.tcl reads the one in the tree (see make budget)
SYN_RUN = $(ORFS) DESIGN_NAME=$(call SYN_DESIGN,$(1)) DESIGN_NICKNAME=$(1) NH_BUDGET_SDC= synth \
	&& $(call SYN_TIMING,$(1))

# One unit's netlist and figures, logged to a file; slack is judged by the table
synth-unit-%:
	@mkdir -p $(SYN_WORK)
	{ $(call SYN_RUN,$*); } >$(SYN_WORK)/unit-$*.log 2>&1 \
		|| { tail -20 $(SYN_WORK)/unit-$*.log; exit 1; }

synth-glue:
	@mkdir -p $(SYN_WORK)
	$(ORFS) DESIGN_NAME=nh_smt DESIGN_NICKNAME=nh_smt FLOW_VARIANT=glue \
		SYNTH_HIERARCHICAL=0 NH_GLUE_UNITS="$(SYN_UNITS)" \
		SYNTH_CANONICALIZE_TCL=$(abspath syn/glue.tcl) \
		$(call SYN_NETLIST,nh_smt,glue) >$(SYN_WORK)/glue.log 2>&1 \
		|| { tail -20 $(SYN_WORK)/glue.log; exit 1; }

# Every unit alone, side by side, then the table
synth-units:
	$(MAKE) --no-print-directory -k -j$(SYN_JOBS) $(addprefix synth-unit-,$(SYN_UNITS))
	python3 syn/report.py $(SYN_WORK) $(SYN_UNITS)

synth-report:
	python3 syn/report.py $(SYN_WORK) nh_smt $(SYN_UNITS)

# Budget files of every unit, part and proof-size layout run,
# syn/budget/<run>.sdc, from the joined block of the last make synth in the
# same build folder. A proof-size run takes the figures of its full-size unit
# (nh_rob for nh_rob_proof) bus by bus.
SYN_BUDGET_SOURCE = $(if $(filter $(1),$(SYN_PART_RUNS)),$(1),$(patsubst %_proof,%,$(1)))
SYN_BUDGET_RUNS = $(SYN_UNITS) $(SYN_PART_RUNS) \
	$(filter-out nh_smt_proof $(SYN_PART_RUNS),$(filter %_proof,$(PNR_UNITS)))

budget:
	python3 syn/budget.py $(SYN_WORK) syn/budget \
		$(foreach run,$(SYN_BUDGET_RUNS),$(run)=$(call SYN_BUDGET_SOURCE,$(run)))

include syn/pnr.mk
