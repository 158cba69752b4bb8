# Place and route through the OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
BUILD ?= build
PNR_UNITS ?= nh_replay nh_regs nh_reconfig nh_recover nh_sb nh_mdp nh_sq_proof nh_lq_proof \
	nh_rob_proof nh_rename_proof nh_freelist_proof nh_sched_half_a_proof nh_sched_half_b_proof \
	nh_sched_ready nh_sched_exec nh_sched_bind nh_sched_core
PNR_WORK := $(abspath $(BUILD))/pnr
PNR_CORES ?= 3
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
	NH_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES) PLATFORM_TCL=$(abspath syn/pnr_modes.tcl) \
	DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1)

# UNIT=name lays out one unit, otherwise every unit in the list runs in turn.
# A run named after a unit with _proof added builds that unit at the proof
# size (see the layout block of syn/config.mk), while nh_smt_proof is the
# proof-size top itself. The scheduler is laid out by its parts, the halves as
# nh_sched_half_a_proof and nh_sched_half_b_proof and the rest of it as
# nh_sched_core (SYN_DESIGN in syn/syn.mk). A run with a budget file,
# syn/budget/<run>.sdc from make budget, is laid out with it.
ifneq ($(filter command line environment,$(origin UNIT)),)
PNR_RUNS := $(UNIT)
else
PNR_RUNS := $(PNR_UNITS)
endif

.PHONY: pnr pnr-report

PNR_LOG = $(PNR_WORK)/$(1).log
PNR_BUDGET = $(wildcard syn/budget/$(1).sdc)
PNR_STAGES = $(foreach folder,results logs objects reports,$(PNR_WORK)/$(folder)/asap7/$(1))
PNR_RUN = echo "pnr: $(1), log in $(call PNR_LOG,$(1))"; \
	rm -f $(PNR_WORK)/logs/asap7/$(1)/base/nh_pnr.log; \
	$(if $(call PNR_BUDGET,$(1)),test $(call PNR_BUDGET,$(1)) -ot \
	$(PNR_WORK)/results/asap7/$(1)/base/1_synth.sdc || rm -rf $(call PNR_STAGES,$(1));) \
	{ $(call PNR_FLOW,$(1),$(2)) finish >$(call PNR_LOG,$(1)) 2>&1 \
	&& $(call PNR_FLOW,$(1),$(2)) RUN_SCRIPT=$(abspath syn/pnr_figures.tcl) \
	RUN_LOG_NAME_STEM=nh_pnr run >>$(call PNR_LOG,$(1)) 2>&1; } || tail -20 $(call PNR_LOG,$(1))

# Runs go one after another because each can take most of the memory. A
# failed run does not stop the list, and the table then fails on its row.
# The figures of an earlier run are removed first so that they cannot stand
# in for a run that failed. The flow does not see a budget file, so a run
# whose budget file is newer than its synthesis starts again from scratch.
pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME not found"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@$(foreach run,$(PNR_RUNS),$(call PNR_RUN,$(run),$(call SYN_DESIGN,$(run)));) true
	python3 syn/pnr_report.py $(PNR_WORK) $(PNR_RUNS)

pnr-report:
	python3 syn/pnr_report.py $(PNR_WORK) $(PNR_RUNS)
