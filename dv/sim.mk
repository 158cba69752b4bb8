# Testbench build and test targets, included by the top Makefile
SIM_DIR := $(BUILD)/sim
SIM_BIN := $(SIM_DIR)/Vnh_tb_top
SIM_JOBS ?= 2
REF_PKG ?= dv/tb/nh_ref_pkg.sv
TSO_PKG ?= dv/tb/nh_tso_checker.sv
TB_SRCS := dv/tb/nh_tb_pkg.sv dv/tb/nh_tb_gen_pkg.sv $(REF_PKG) $(TSO_PKG) \
	dv/tb/nh_tb_fe.sv dv/tb/nh_tb_exec.sv dv/tb/nh_tb_cache.sv dv/tb/nh_tb_top.sv
RTL_SRCS := $(shell cat $(RTL_F))
HDR_DUMP := $(SIM_DIR)/nh_regs_dump.txt
SIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	--x-assign unique --x-initial unique -O2 -j $(SIM_JOBS) --build-jobs $(SIM_JOBS) \
	-CFLAGS -O1 --output-split 4000 --top-module nh_tb_top \
	-Idv/tb -Mdir $(SIM_DIR)/obj

.PHONY: test sim-build

sim-build: $(SIM_BIN)

$(SIM_BIN): $(TB_SRCS) $(wildcard dv/tb/*.svh) $(RTL_SRCS)
	@mkdir -p $(SIM_DIR)
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(VERILATOR) $(SIM_FLAGS) $(RTL_SRCS) $(TB_SRCS) -o $(abspath $(SIM_BIN)) >$(SIM_DIR)/build.log 2>&1 \
		|| { tail -40 $(SIM_DIR)/build.log; exit 1; }

# Register header values as the C compiler sees them
$(HDR_DUMP): dv/tests/cases/nh_regs_dump.c sw/include/nh_regs.h
	@mkdir -p $(SIM_DIR)
	gcc -std=c99 -Wall -Werror -Isw/include -o $(SIM_DIR)/nh_regs_dump $<
	$(SIM_DIR)/nh_regs_dump >$@

ifdef TEST
test: $(SIM_BIN)
	-@$(MAKE) --no-print-directory $(HDR_DUMP)
	$(SIM_BIN) +TEST=$(TEST) +SEED=$(or $(SEED),1) +verilator+seed+$(or $(SEED),1) \
		+verilator+rand+reset+2 +HDR_DUMP=$(HDR_DUMP) +WORKDIR=$(SIM_DIR) | tee $(SIM_DIR)/$(TEST)_$(or $(SEED),1).log
	@grep -q "^PASS $(TEST)$$" $(SIM_DIR)/$(TEST)_$(or $(SEED),1).log
else
test: $(SIM_BIN)
	-@$(MAKE) --no-print-directory $(HDR_DUMP)
	JOBS=$(SIM_JOBS) dv/tests/run_tests.sh $(SIM_BIN) dv/tests/test_list.txt \
		dv/tests/known_issues.txt $(SIM_DIR)/logs +HDR_DUMP=$(HDR_DUMP) \
		+WORKDIR=$(abspath $(SIM_DIR))/logs
endif
