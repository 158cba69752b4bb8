# LQ and SQ unit test: make -C dv/unit/lsq [BUILD=dir] [SEEDS="1 2 3"]
ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_lsq
SEEDS ?= 1 2 3
# Threads, address window in doublewords, invalidations per 1000 cycles and
# program mode (random, fill for whole SQ partitions, one of the directed SQ
# lap cases full_late, wrap_load and wrap_branch, retry_storm, fe_exc for
# front-end exceptions behind full partitions, or flush_addr for addresses in
# the cycle of the flush that kills them). A load never sits behind a full SQ
# partition at the proof size, whose ROB partitions are no larger than its SQ
# partitions, so full_late runs at full size only, and fe_exc there takes its
# excepting uops with the partitions only partly full.
CONFIGS ?= 1:32:20:random 2:32:20:random 4:32:20:random 1:4:20:random 4:4:20:random \
	1:16:250:random 1:4:0:fill 2:4:0:fill 4:4:0:fill \
	1:4:0:full_late 2:4:0:full_late 4:4:0:full_late 4:4:0:wrap_load 4:4:0:wrap_branch \
	1:32:0:retry_storm 2:32:0:retry_storm 4:32:0:retry_storm \
	1:4:0:fe_exc 2:4:0:fe_exc 4:4:0:fe_exc 1:32:20:flush_addr 2:32:20:flush_addr 4:32:20:flush_addr
PROOF_CONFIGS ?= 1:8:20:random 2:4:20:random 2:4:0:fill \
	1:4:0:wrap_load 2:4:0:wrap_load 1:4:0:wrap_branch 2:4:0:wrap_branch \
	1:4:0:retry_storm 2:4:0:retry_storm 1:4:0:fe_exc 2:4:20:flush_addr
VERILATOR ?= verilator
RTL := $(addprefix $(ROOT)/rtl/,nh_pkg.sv nh_lq_ring.sv nh_lq_order.sv nh_lq_prio.sv nh_lq_pipe.sv nh_lq_train.sv nh_lq_resend.sv nh_lq.sv nh_sq.sv)
VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	-Wno-UNUSEDPARAM --x-assign unique --x-initial unique -O2 --top-module nh_lsq_tb

.PHONY: test
test: $(BUILD)/full/Vnh_lsq_tb $(BUILD)/proof/Vnh_lsq_tb
	@for size in full proof; do \
	  configs="$(CONFIGS)"; [ $$size = proof ] && configs="$(PROOF_CONFIGS)"; \
	  for config in $$configs; do for seed in $(SEEDS); do \
	    set -- $$(echo $$config | tr : ' '); \
	    log=$(BUILD)/$$size.t$$1.w$$2.i$$3.$$4.s$$seed.log; \
	    $(BUILD)/$$size/Vnh_lsq_tb +SEED=$$seed +THREADS=$$1 +DWORDS=$$2 +INVAL=$$3 +MODE=$$4 \
	      +verilator+seed+$$seed +verilator+rand+reset+2 >$$log 2>&1; \
	    echo "$$size $$(grep -h '^PASS\|^FAIL' $$log || echo 'FAIL nh_lsq_tb no result') $$config seed $$seed"; \
	    grep -q "^PASS nh_lsq_tb" $$log || exit 1; \
	  done; done; \
	done

$(BUILD)/full/Vnh_lsq_tb $(BUILD)/proof/Vnh_lsq_tb: $(BUILD)/%/Vnh_lsq_tb: $(RTL) nh_lsq_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) $(if $(filter proof,$*),-GProof=1) -Mdir $(@D)/obj -o $@ $(RTL) \
	  nh_lsq_tb.sv >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
