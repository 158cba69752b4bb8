# Store buffer unit test at full and proof size: make -C dv/unit/sb BUILD=<dir> SEEDS="1 2 3"
BUILD ?= build
SEEDS ?= 1 2 3 4
ROOT := ../../..
SOURCES := $(ROOT)/rtl/nh_pkg.sv $(ROOT)/rtl/nh_sb.sv tb_sb.sv
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-WIDTH --top-module tb_sb

.PHONY: test

test: $(BUILD)/full/tb_sb $(BUILD)/proof/tb_sb
	set -e; for seed in $(SEEDS); do \
	  $(BUILD)/full/tb_sb +seed=$$seed | tee $(BUILD)/full_$$seed.log | grep -q '^PASS'; \
	  $(BUILD)/proof/tb_sb +seed=$$seed | tee $(BUILD)/proof_$$seed.log | grep -q '^PASS'; \
	done

$(BUILD)/full/tb_sb: $(SOURCES)
	mkdir -p $(BUILD)/full && verilator $(VFLAGS) -Mdir $(BUILD)/full $(SOURCES) -o tb_sb

$(BUILD)/proof/tb_sb: $(SOURCES)
	mkdir -p $(BUILD)/proof && verilator $(VFLAGS) -GProof=1 -Mdir $(BUILD)/proof $(SOURCES) -o tb_sb
