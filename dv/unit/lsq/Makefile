# LQ and SQ unit test: make -C dv/unit/lsq [BUILD=dir] [SEEDS="1 2 3"]
ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_lsq
SEEDS ?= 1 2 3
# Threads, address window in doublewords and invalidations per 1000 cycles
CONFIGS ?= 1:32:20 2:32:20 4:32:20 1:4:20 4:4:20 1:16:250
VERILATOR ?= verilator
RTL := $(addprefix $(ROOT)/rtl/,nh_pkg.sv nh_lq_ring.sv nh_lq_order.sv nh_lq_pipe.sv nh_lq.sv nh_sq.sv)
BIN := $(BUILD)/Vnh_lsq_tb

.PHONY: test
test: $(BIN)
	@for config in $(CONFIGS); do for seed in $(SEEDS); do \
	  set -- $$(echo $$config | tr : ' '); \
	  log=$(BUILD)/t$$1.w$$2.i$$3.s$$seed.log; \
	  $(BIN) +SEED=$$seed +THREADS=$$1 +DWORDS=$$2 +INVAL=$$3 +verilator+seed+$$seed \
	    +verilator+rand+reset+2 >$$log 2>&1; \
	  grep -h "^nh_lsq_tb\|^PASS\|^FAIL" $$log; \
	  grep -q "^PASS nh_lsq_tb" $$log || exit 1; \
	done; done

$(BIN): $(RTL) nh_lsq_tb.sv
	@mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	  -Wno-UNUSEDPARAM --x-assign unique --x-initial unique -O2 --top-module nh_lsq_tb \
	  -Mdir $(BUILD)/obj -o $(BIN) $(RTL) nh_lsq_tb.sv >$(BUILD)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/build.log; exit 1; }
