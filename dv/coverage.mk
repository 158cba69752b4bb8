# Line, branch and cover-point coverage over the test list and the unit testbenches
COV_DIR := $(abspath $(BUILD))/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_POINTS := dv/coverage/nh_cover_points.sv
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_TARGET ?= 90

# The top-level build is the test build with coverage and its own object folder
COV_TOP_FLAGS := $(filter-out -Mdir $(SIM_DIR)/obj,$(SIM_FLAGS)) $(COV_FLAGS)
COV_UNIT_FLAGS := $(UNIT_VFLAGS) $(COV_FLAGS) -Wno-MULTITOP

COV_RENAME_SRCS := rtl/nh_pkg.sv rtl/nh_rename_map.sv rtl/nh_rename_group.sv rtl/nh_rename.sv \
	rtl/nh_refcount.sv rtl/nh_freelist_walk.sv rtl/nh_freelist_class.sv rtl/nh_freelist.sv \
	dv/unit/rename/tb_rename.sv
COV_LSQ_SRCS := rtl/nh_pkg.sv rtl/nh_lq_ring.sv rtl/nh_lq_order.sv rtl/nh_lq_prio.sv rtl/nh_lq_pipe.sv rtl/nh_lq_train.sv rtl/nh_lq_resend.sv rtl/nh_lq.sv \
	rtl/nh_sq.sv dv/unit/lsq/nh_lsq_tb.sv
COV_SB_SRCS := rtl/nh_pkg.sv rtl/nh_sb.sv dv/unit/sb/tb_sb.sv
COV_RECONFIG_SRCS := rtl/nh_pkg.sv rtl/nh_regs.sv rtl/nh_reconfig.sv dv/unit/sb/tb_reconfig.sv

COV_UNIT_BINS := $(addprefix $(COV_DIR)/unit/,rename0/tb rename1/tb rob_full/tb rob_proof/tb \
	sched/tb lsq_full/tb lsq_proof/tb sb_full/tb sb_proof/tb reconfig/tb mdp/tb refcount/tb)

.PHONY: coverage coverage-build

coverage-build: $(COV_DIR)/top/Vnh_tb_top $(COV_UNIT_BINS)

# Built as the test build is, with the test bodies at -O0
$(COV_DIR)/top/Vnh_tb_top: $(TB_SRCS) $(wildcard dv/tb/*.svh) $(RTL_SRCS) $(COV_POINTS)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_TOP_FLAGS) -Mdir $(@D)/obj $(RTL_SRCS) $(TB_SRCS) $(COV_POINTS) -o $@ \
		>$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	$(call sim_split_bodies,$(@D)/obj)
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(@D)/obj -f Vnh_tb_top.mk -f test_bodies.mk \
		-j $(SIM_JOBS) >>$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# name, sources, top module, parameters
define cov_unit
$(COV_DIR)/unit/$(1)/tb: $(2) $(COV_POINTS)
	@mkdir -p $$(@D)
	$(VERILATOR) $(COV_UNIT_FLAGS) --top-module $(3) $(4) -Mdir $$(@D)/obj $(2) $(COV_POINTS) \
		-o $$@ >$$(@D)/build.log 2>&1 || { tail -30 $$(@D)/build.log; exit 1; }
endef

# gcc takes many minutes to optimize the long test task of the rename testbench
$(eval $(call cov_unit,rename0,$(COV_RENAME_SRCS),tb_rename,-GProofSize=0 -CFLAGS -O0))
$(eval $(call cov_unit,rename1,$(COV_RENAME_SRCS),tb_rename,-GProofSize=1 -CFLAGS -O0))
$(eval $(call cov_unit,rob_full,$(UNIT_ROB_SRCS),tb_rob,))
$(eval $(call cov_unit,rob_proof,$(UNIT_ROB_SRCS),tb_rob,-GProof=1))
$(eval $(call cov_unit,sched,$(UNIT_SCHED_SRCS),tb_sched,))
$(eval $(call cov_unit,lsq_full,$(COV_LSQ_SRCS),nh_lsq_tb,))
$(eval $(call cov_unit,lsq_proof,$(COV_LSQ_SRCS),nh_lsq_tb,-GProof=1))
$(eval $(call cov_unit,sb_full,$(COV_SB_SRCS),tb_sb,))
$(eval $(call cov_unit,sb_proof,$(COV_SB_SRCS),tb_sb,-GProof=1))
$(eval $(call cov_unit,reconfig,$(COV_RECONFIG_SRCS),tb_reconfig,))
$(eval $(call cov_unit,mdp,$(UNIT_MDP_SRCS),tb_mdp,))
$(eval $(call cov_unit,refcount,$(UNIT_REFCOUNT_SRCS),tb_refcount,))

# The test list runs through the same runner and known-issues list as make
# test, and the unit runs are those of make unit, so this target also gives
# their verdicts
coverage: coverage-build
	-@$(MAKE) --no-print-directory $(HDR_DUMP)
	rm -rf $(COV_DIR)/data $(COV_DIR)/logs $(COV_DIR)/runs
	mkdir -p $(COV_DIR)/data
	status=0; \
	COV_TOP_BIN=$(COV_DIR)/top/Vnh_tb_top COV_DATA=$(COV_DIR)/data JOBS=$(SIM_JOBS) \
		dv/tests/run_tests.sh dv/coverage/sim.sh dv/tests/test_list.txt dv/tests/known_issues.txt \
		$(COV_DIR)/logs +HDR_DUMP=$(abspath $(HDR_DUMP)) +WORKDIR=$(COV_DIR)/logs || status=1; \
	JOBS=$(SIM_JOBS) SEEDS="$(UNIT_SEEDS)" SCHED_TESTS="$(UNIT_SCHED_TESTS)" dv/coverage/run.sh $(COV_DIR) || status=1; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat || exit 1; \
	verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat >/dev/null || exit 1; \
	python3 dv/coverage/report.py $(COV_DIR)/merged.dat --rtl-list $(RTL_F) \
		--exclusions $(COV_EXCLUSIONS) --covers $(COV_POINTS) --target $(COV_TARGET) \
		--missed $(COV_DIR)/missed.txt >$(COV_DIR)/report.txt || status=1; \
	cat $(COV_DIR)/report.txt; \
	[ $$status -eq 0 ] || echo "coverage: a test, a unit run or a figure failed"; \
	exit $$status
