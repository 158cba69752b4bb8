# Synthesis and layout through the OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
UNIT ?= nh_smt
SYN_UNITS := nh_rename nh_freelist nh_rob nh_recover nh_sched nh_replay \
	nh_lq nh_sq nh_sb nh_reconfig nh_regs
SYN_WORK := $(abspath $(BUILD))/syn
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	WORK_HOME=$(SYN_WORK) NH_ROOT=$(CURDIR) NUM_CORES=$(shell nproc)
SYN_RUN = $(SYN_WORK)/logs/asap7/$(1)/base

.PHONY: synth synth-units synth-report pnr

# One run: the whole block by default, or one unit with UNIT=name
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME not found"; exit 1; }
	env -u MAKEFLAGS -u MFLAGS $(ORFS) DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT) synth
	env -u MAKEFLAGS -u MFLAGS $(ORFS) DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT) \
		RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=nh_timing run >/dev/null
	python3 syn/report.py $(SYN_WORK) $(UNIT)

# Every unit, side by side, then the table
synth-units:
	$(MAKE) -k $(addprefix synth-unit-,$(SYN_UNITS))
	python3 syn/report.py $(SYN_WORK) nh_smt $(SYN_UNITS)

synth-unit-%:
	$(MAKE) --no-print-directory synth UNIT=$* >$(SYN_WORK)-$*.log 2>&1 \
		|| { tail -20 $(SYN_WORK)-$*.log; exit 1; }

synth-report:
	python3 syn/report.py $(SYN_WORK) nh_smt $(SYN_UNITS)

pnr:
	@echo "pnr: the layout run is not set up yet" && exit 1
