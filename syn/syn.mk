# Synthesis and layout through the OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
SYN_WORK := $(abspath $(BUILD))/syn
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	WORK_HOME=$(SYN_WORK) NH_ROOT=$(CURDIR) NUM_CORES=$(shell nproc)

.PHONY: synth pnr

# Full-size synthesis and post-synthesis timing at both corners
synth:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME not found"; exit 1; }
	$(ORFS) synth
	$(ORFS) floorplan
	@grep -H "slack\|Cell area\|Chip area" $(SYN_WORK)/reports/asap7/nh_smt/base/synth_stat.txt \
		$(SYN_WORK)/logs/asap7/nh_smt/base/2_1_floorplan.log | head -40

pnr:
	@echo "pnr: the layout run is not set up yet" && exit 1
