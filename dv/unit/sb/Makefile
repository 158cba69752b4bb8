# Store buffer, register and reconfiguration unit tests: make -C dv/unit/sb BUILD=<dir> SEEDS="1 2 3"
BUILD ?= build
SEEDS ?= 1 2 3 4
ROOT := ../../..
SB_SOURCES := $(ROOT)/rtl/nh_pkg.sv $(ROOT)/rtl/nh_sb.sv tb_sb.sv
CFG_SOURCES := $(ROOT)/rtl/nh_pkg.sv $(ROOT)/rtl/nh_regs.sv $(ROOT)/rtl/nh_reconfig.sv tb_reconfig.sv
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-WIDTH

.PHONY: test

test: $(BUILD)/full/tb_sb $(BUILD)/proof/tb_sb $(BUILD)/reconfig/tb_reconfig
	set -e; for seed in $(SEEDS); do \
	  $(BUILD)/full/tb_sb +seed=$$seed | tee $(BUILD)/full_$$seed.log | grep -q '^PASS'; \
	  $(BUILD)/proof/tb_sb +seed=$$seed | tee $(BUILD)/proof_$$seed.log | grep -q '^PASS'; \
	done
	$(BUILD)/reconfig/tb_reconfig | tee $(BUILD)/reconfig.log | grep -q '^PASS'

$(BUILD)/full/tb_sb: $(SB_SOURCES)
	mkdir -p $(@D) && verilator $(VFLAGS) --top-module tb_sb -Mdir $(@D) $(SB_SOURCES) -o tb_sb

$(BUILD)/proof/tb_sb: $(SB_SOURCES)
	mkdir -p $(@D) && verilator $(VFLAGS) --top-module tb_sb -GProof=1 -Mdir $(@D) $(SB_SOURCES) -o tb_sb

$(BUILD)/reconfig/tb_reconfig: $(CFG_SOURCES)
	mkdir -p $(@D) && verilator $(VFLAGS) --top-module tb_reconfig -Mdir $(@D) $(CFG_SOURCES) -o tb_reconfig
