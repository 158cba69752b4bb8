# Synthesis and layout through the OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
UNIT ?= nh_smt
SYN_UNITS := nh_rename nh_freelist nh_rob nh_recover nh_sched nh_replay \
	nh_lq nh_sq nh_sb nh_reconfig nh_regs nh_mdp
# Parts laid out on their own, as unit:instance in the joined netlist
SYN_PARTS := nh_sched_bind:u_sched/u_bind nh_rob:u_rob
SYN_PART_ARGS = $(foreach part,$(SYN_PARTS),--part=$(firstword $(subst :, ,$(part))))
SYN_JOBS ?= $(shell nproc)
SYN_WORK := $(abspath $(BUILD))/syn
ORFS = env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) NH_ROOT=$(CURDIR) \
	NUM_CORES=$(shell nproc)
SYN_NETLIST = $(SYN_WORK)/results/asap7/$(1)/$(2)/1_2_yosys.v
SYN_JOIN = $(foreach u,$(SYN_UNITS),$(call SYN_NETLIST,$(u),base)) $(call SYN_NETLIST,nh_smt,glue)
SYN_TIMING = $(ORFS) DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) \
	RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=nh_timing $(2) run >/dev/null

.PHONY: synth synth-units synth-report synth-glue pnr

# The whole block is synthesized bottom-up: every unit on its own and side by
# side, then the top with the units as black boxes, then the netlists joined
# and timed as one. ABC maps one module at a time, so a single run of the
# whole block would take the sum of the units' mapping times.
ifeq ($(UNIT),nh_smt)
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME not found"; exit 1; }
	$(MAKE) --no-print-directory -k -j$(SYN_JOBS) $(addprefix synth-unit-,$(SYN_UNITS)) synth-glue
	$(ORFS) DESIGN_NAME=nh_smt DESIGN_NICKNAME=nh_smt SYNTH_NETLIST_FILES="$(SYN_JOIN)" synth
	$(call SYN_TIMING,nh_smt,NH_JOINED_UNITS="$(SYN_UNITS)" NH_JOINED_PARTS="$(SYN_PARTS)")
	python3 syn/report.py $(SYN_WORK) nh_smt $(SYN_UNITS) $(SYN_PART_ARGS)
else
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME not found"; exit 1; }
	$(ORFS) DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT) synth
	$(call SYN_TIMING,$(UNIT))
	python3 syn/report.py $(SYN_WORK) $(UNIT)
endif

# One unit's netlist and figures, logged to a file; slack is judged by the table
synth-unit-%:
	@mkdir -p $(SYN_WORK)
	{ $(ORFS) DESIGN_NAME=$* DESIGN_NICKNAME=$* synth && $(call SYN_TIMING,$*); } \
		>$(SYN_WORK)/unit-$*.log 2>&1 || { tail -20 $(SYN_WORK)/unit-$*.log; exit 1; }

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
	python3 syn/report.py $(SYN_WORK) nh_smt $(SYN_UNITS) $(SYN_PART_ARGS)

include syn/pnr.mk
