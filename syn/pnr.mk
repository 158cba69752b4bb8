# Place and route through the OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
BUILD ?= build
PNR_UNITS ?= nh_replay nh_regs nh_reconfig nh_recover nh_sb nh_sq_proof nh_lq_proof \
	nh_rob_proof nh_rename_proof nh_freelist_proof nh_sched_half_a_proof nh_sched_half_b_proof \
	nh_sched_ready nh_sched_exec nh_sched_bind
PNR_WORK := $(abspath $(BUILD))/pnr
PNR_CORES ?= 3
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
	NH_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES) \
	DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1)

# UNIT=name lays out one unit, otherwise every unit in the list runs in turn.
# A run named after a unit with _proof added builds that unit at the proof
# size (see the layout block of syn/config.mk), while nh_smt_proof is the
# proof-size top itself. The scheduler is laid out by its parts, the halves as
# nh_sched_half_a_proof and nh_sched_half_b_proof.
ifneq ($(filter command line environment,$(origin UNIT)),)
PNR_RUNS := $(UNIT)
else
PNR_RUNS := $(PNR_UNITS)
endif

.PHONY: pnr pnr-report

# Runs go one after another because each can take most of the memory. A
# failed run does not stop the list, and the table then fails on its row.
# The figures of an earlier run are removed first so that they cannot stand
# in for a run that failed.
pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME not found"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@for unit in $(PNR_RUNS); do \
		echo "pnr: $$unit, log in $(PNR_WORK)/$$unit.log"; \
		case $$unit in \
			nh_smt_proof) design=$$unit ;; \
			nh_sched_half_?_proof) design=nh_sched_half ;; \
			*_proof) design=$${unit%_proof} ;; \
			*) design=$$unit ;; \
		esac; \
		rm -f $(PNR_WORK)/logs/asap7/$$unit/base/nh_pnr.log; \
		$(call PNR_FLOW,$$unit,$$design) finish >$(PNR_WORK)/$$unit.log 2>&1 \
			|| { tail -20 $(PNR_WORK)/$$unit.log; continue; }; \
		$(call PNR_FLOW,$$unit,$$design) RUN_SCRIPT=$(abspath syn/pnr_figures.tcl) \
			RUN_LOG_NAME_STEM=nh_pnr run >>$(PNR_WORK)/$$unit.log 2>&1; \
	done
	python3 syn/pnr_report.py $(PNR_WORK) $(PNR_RUNS)

pnr-report:
	python3 syn/pnr_report.py $(PNR_WORK) $(PNR_RUNS)
