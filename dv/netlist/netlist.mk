# Gate-level simulation of the synthesized netlist. NETLIST may name several files.
UNIT ?= nh_smt
NET_DIR := $(abspath $(BUILD))/netlist
NETLIST ?= $(abspath $(BUILD))/syn/results/asap7/$(UNIT)/base/1_2_yosys.v
NET_TEST ?= smoke
NET_SEED ?= 1
CELL_DIR ?= /opt/orfs/flow/platforms/asap7/verilog/stdcell
CELL_MODELS = $(addprefix $(CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
MACRO_MODELS := syn/fakeregfile_64x64.sv
IVERILOG ?= iverilog
VVP ?= vvp
NET_TIME = /usr/bin/time -f "$(1): %e s elapsed, %M KB peak"

# The top-level testbench on the netlist. Verilator gets the netlist mapped by
# yosys into the liberty's cell functions, which it builds faster and in less
# memory than the PDK's cell models. The joined netlist is split by unit, and
# each unit is flattened on its own, because yosys needs about 16 GB to flatten
# the whole block at once. The netlist top keeps its unit instances and is
# renamed, and a shim with the RTL top's name and ports takes its place in the
# testbench build. Its C++ is compiled at -O0, about nine times faster than -O1
# on gate-level code.
FLOW_HOME ?= /opt/orfs/flow
LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
NET_SIM_DIR := $(NET_DIR)/sim
NET_SIM_BIN := $(NET_SIM_DIR)/Vnh_tb_top
NET_PARTS := $(NET_SIM_DIR)/units
NET_UNITS := nh_freelist nh_lq nh_mdp nh_reconfig nh_recover nh_regs nh_rename nh_replay nh_rob nh_sb \
	nh_sched nh_sq
NET_GATES := $(NET_PARTS)/nh_smt_gates.v $(NET_UNITS:%=$(NET_PARTS)/%.flat.v)
NET_SIM_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 -j $(SIM_JOBS) --build-jobs $(SIM_JOBS) \
	-CFLAGS -O0 --output-split 4000 --top-module nh_tb_top -Idv/tb -Mdir $(NET_SIM_DIR)/obj
NET_LIB_FLAGS := --cc --build --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
	--x-initial unique -O2 -j 1 --build-jobs $(SIM_JOBS) -CFLAGS -O0 --output-split 4000

# NET_MEM_BYTES caps the address space of every build step, so that a step
# short of memory fails instead of pushing other work out. The largest yosys
# and Verilator steps stay under 6 GB. Icarus needs about 11 GB for the whole
# block, so the reset check has a cap of its own and does not start unless
# that much memory is free.
NET_MEM_BYTES ?= 8589934592
NET_RESET_MEM_BYTES ?= 12884901888
NET_LIMIT = $(if $(NET_MEM_BYTES),prlimit --as=$(NET_MEM_BYTES))
NET_RESET_LIMIT = $(if $(NET_RESET_MEM_BYTES),prlimit --as=$(NET_RESET_MEM_BYTES))

.PHONY: netlist-test netlist-sim-build netlist-gates netlist-reset netlist-check netlist-unit-test \
	netlist-regress

netlist-check:
	@test -n "$(strip $(NETLIST))" || { echo "netlist: NETLIST is empty"; exit 1; }
	@for f in $(NETLIST); do test -f "$$f" || { echo "netlist: $$f not found, run make synth first"; exit 1; }; done
	@test -d "$(CELL_DIR)" || { echo "netlist: cell models not found in $(CELL_DIR)"; exit 1; }
	@test -d "$(LIB_DIR)" || { echo "netlist: liberty files not found in $(LIB_DIR)"; exit 1; }

# The split rewrites only the parts that changed, so after a new synthesis of a
# few units only those units are flattened and built again. A new NETLIST or
# NET_INLINE_UNITS is noted in a file, since a time stamp would not show it.
net_note = $(shell mkdir -p $(NET_SIM_DIR) && { test -f $(1) && test "$$(cat $(1))" = "$(2)" || echo "$(2)" >$(1); })
$(NET_PARTS)/units.txt: $(wildcard $(NETLIST)) $(NET_SIM_DIR)/netlist.txt dv/netlist/split_units.py \
		| netlist-check
	python3 dv/netlist/split_units.py --top nh_smt --out $(NET_PARTS) $(NETLIST)
	@test "$$(cat $@)" = "$$(printf '%s\n' $(NET_UNITS))" \
		|| { echo "netlist: the units of the netlist are not those of NET_UNITS"; rm -f $@; exit 1; }

$(NET_UNITS:%=$(NET_PARTS)/%.v) $(NET_UNITS:%=$(NET_PARTS)/%.stub.v) $(NET_PARTS)/nh_smt.v: \
	$(NET_PARTS)/units.txt ;

$(NET_PARTS)/%.flat.v: $(NET_PARTS)/%.v dv/netlist/flatten.tcl
	$(NET_LIMIT) $(call NET_TIME,yosys flatten $*) $(YOSYS) -q -l $(NET_PARTS)/$*.flat.log \
		-c dv/netlist/flatten.tcl -- $@ $(LIB_DIR) $* $* $(NET_PARTS)/$*.v

$(NET_PARTS)/nh_smt_gates.v: $(NET_PARTS)/nh_smt.v $(NET_UNITS:%=$(NET_PARTS)/%.stub.v) \
		dv/netlist/flatten.tcl
	$(NET_LIMIT) $(call NET_TIME,yosys flatten nh_smt) $(YOSYS) -q -l $(NET_PARTS)/nh_smt.flat.log \
		-c dv/netlist/flatten.tcl -- $@ $(LIB_DIR) nh_smt nh_smt_gates $(NET_PARTS)/nh_smt.v \
		-lib $(NET_UNITS:%=$(NET_PARTS)/%.stub.v)

netlist-gates: $(NET_GATES)

netlist-sim-build: $(NET_SIM_BIN)

# Each unit is verilated and compiled on its own into a library with a wrapper
# module of the unit's name, so the peak is that of the largest unit. Verilator's
# own hierarchical mode parses the whole block first, which took over 10 GB.
$(NET_PARTS)/lib/%/built: $(NET_PARTS)/%.flat.v $(MACRO_MODELS)
	@rm -rf $(@D) && mkdir -p $(@D)
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(NET_LIMIT) $(call NET_TIME,verilator $*) \
		$(VERILATOR) $(NET_LIB_FLAGS) --lib-create $* --top-module $* -Mdir $(@D) $< $(MACRO_MODELS) \
		>$(NET_PARTS)/lib/$*.log 2>&1 || { tail -40 $(NET_PARTS)/lib/$*.log; exit 1; }
	touch $@

# Units built into the testbench model rather than behind a library wrapper
NET_INLINE_UNITS ?=
NET_LIB_UNITS := $(filter-out $(NET_INLINE_UNITS),$(NET_UNITS))
NET_LIBS := $(foreach unit,$(NET_LIB_UNITS),$(NET_PARTS)/lib/$(unit)/lib$(unit).a)
NET_BUILT := $(NET_LIB_UNITS:%=$(NET_PARTS)/lib/%/built)
NET_WRAPPERS := $(foreach unit,$(NET_LIB_UNITS),$(NET_PARTS)/lib/$(unit)/$(unit).sv)
NET_INLINE := $(NET_INLINE_UNITS:%=$(NET_PARTS)/%.flat.v)

ifneq ($(filter netlist-test netlist-regress netlist-gates netlist-sim-build,$(MAKECMDGOALS)),)
$(call net_note,$(NET_SIM_DIR)/netlist.txt,$(abspath $(NETLIST)))
$(call net_note,$(NET_SIM_DIR)/inline.txt,$(NET_INLINE_UNITS))
endif

$(NET_SIM_BIN): $(NET_PARTS)/nh_smt_gates.v $(NET_BUILT) $(NET_INLINE) dv/netlist/nh_smt_shim.sv \
		dv/netlist/netlist.mk $(NET_SIM_DIR)/inline.txt \
		$(TB_SRCS) $(wildcard dv/tb/*.svh) rtl/nh_pkg.sv
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(NET_LIMIT) $(call NET_TIME,verilator build) \
		$(VERILATOR) $(NET_SIM_FLAGS) rtl/nh_pkg.sv $(NET_PARTS)/nh_smt_gates.v $(NET_INLINE) \
		$(NET_WRAPPERS) $(NET_LIBS) dv/netlist/nh_smt_shim.sv $(TB_SRCS) -o $(NET_SIM_BIN) \
		>$(NET_SIM_DIR)/build.log 2>&1 || { tail -40 $(NET_SIM_DIR)/build.log; exit 1; }
	@tail -1 $(NET_SIM_DIR)/build.log
	@# Verilator leaves the binary alone when its own inputs are unchanged
	@touch $@

netlist-test: $(NET_SIM_BIN)
	-@$(MAKE) --no-print-directory $(HDR_DUMP)
	$(call NET_TIME,$(NET_TEST)) $(NET_SIM_BIN) +TEST=$(NET_TEST) +SEED=$(NET_SEED) \
		+verilator+seed+$(NET_SEED) +verilator+rand+reset+2 +HDR_DUMP=$(HDR_DUMP) \
		+WORKDIR=$(NET_SIM_DIR) 2>&1 | tee $(NET_SIM_DIR)/$(NET_TEST)_$(NET_SEED).log
	@grep -q "^PASS $(NET_TEST)$$" $(NET_SIM_DIR)/$(NET_TEST)_$(NET_SEED).log

# Every test of the gate-level list, one at a time, then the reset check, each
# with its verdict, time and peak memory in the summary
NET_TEST_LIST ?= dv/netlist/tests.txt
NET_SUMMARY := $(NET_DIR)/summary.txt

netlist-regress: $(NET_SIM_BIN)
	@test -f $(NET_TEST_LIST) || { echo "netlist-regress: $(NET_TEST_LIST) not found"; exit 1; }
	@echo "netlist $(abspath $(NETLIST))" >$(NET_SUMMARY)
	@status=0; \
	while read -r name seed; do \
		$(MAKE) --no-print-directory netlist-test NET_TEST=$$name NET_SEED=$$seed \
			>$(NET_SIM_DIR)/regress_$${name}_$$seed.out 2>&1 && verdict=PASS || { verdict=FAIL; status=1; }; \
		usage=$$(grep -h "^$$name: .* elapsed" $(NET_SIM_DIR)/$${name}_$$seed.log 2>/dev/null | tail -1); \
		echo "$$verdict $$name $$seed $${usage#*: }" | tee -a $(NET_SUMMARY); \
	done < <(grep -v '^\s*#' $(NET_TEST_LIST) | awk 'NF >= 2 {print $$1, $$2}'); \
	$(MAKE) --no-print-directory netlist-reset UNIT=nh_smt >$(NET_DIR)/regress_reset.out 2>&1 \
		&& verdict=PASS || { verdict=FAIL; status=1; }; \
	usage=$$(grep -h "^\(iverilog\|vvp\): .* elapsed" $(NET_DIR)/regress_reset.out | tr '\n' ' '); \
	echo "$$verdict netlist_reset nh_smt $$usage" | tee -a $(NET_SUMMARY); \
	exit $$status

# Reset from X in Icarus, with the cell models as the PDK ships them
NET_RESET_TB_nh_smt := nh_net_reset_tb
NET_RESET_TB_nh_regs := nh_net_reset_regs_tb
NET_RESET_TB = $(NET_RESET_TB_$(UNIT))

netlist-reset: netlist-check
	@test -n "$(NET_RESET_TB)" || { echo "netlist-reset: no reset testbench for $(UNIT)"; exit 1; }
	@free=$$(awk '/^MemAvailable:/ {print $$2 * 1024}' /proc/meminfo); \
	test -z "$(NET_RESET_MEM_BYTES)" || test "$$free" -ge "$(NET_RESET_MEM_BYTES)" \
		|| { echo "netlist-reset: $$((free >> 20)) MB free, NET_RESET_MEM_BYTES asks for $$(($(NET_RESET_MEM_BYTES) >> 20))"; exit 1; }
	@mkdir -p $(NET_DIR)
	$(NET_RESET_LIMIT) $(call NET_TIME,iverilog) $(IVERILOG) -g2012 -Idv/netlist -s $(NET_RESET_TB) \
		-o $(NET_DIR)/$(UNIT)_reset.vvp dv/netlist/$(NET_RESET_TB).sv $(NETLIST) \
		$(MACRO_MODELS) $(CELL_MODELS) >$(NET_DIR)/$(UNIT)_reset_build.log 2>&1 \
		|| { grep -v "ifnone with an edge" $(NET_DIR)/$(UNIT)_reset_build.log | tail -20; exit 1; }
	@tail -1 $(NET_DIR)/$(UNIT)_reset_build.log
	$(NET_RESET_LIMIT) $(call NET_TIME,vvp) $(VVP) -n $(NET_DIR)/$(UNIT)_reset.vvp 2>&1 | tee $(NET_DIR)/$(UNIT)_reset.log
	@grep -q "^PASS netlist_reset $(UNIT)$$" $(NET_DIR)/$(UNIT)_reset.log

# One unit's netlist in place of its RTL in the top-level testbench, with the
# cell models as the PDK ships them. It suits a unit whose ports are all packed.
# The RTL top passes Cfg to every unit, and the netlist has no parameters, so a
# missing parameter is allowed here while a missing pin or a pin of the wrong
# width fails the build.
NET_UNIT_DIR := $(NET_DIR)/unit-$(UNIT)
NET_UNIT_BIN := $(NET_UNIT_DIR)/Vnh_tb_top
NET_UNIT_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	-Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC -Wwarn-PINNOTFOUND -Wno-SPECIFYIGN --x-assign unique \
	--x-initial unique \
	-O2 -j $(SIM_JOBS) --build-jobs $(SIM_JOBS) -CFLAGS -O0 --output-split 4000 \
	--top-module nh_tb_top -Idv/tb -Mdir $(NET_UNIT_DIR)/obj

$(NET_UNIT_BIN): $(wildcard $(NETLIST)) $(TB_SRCS) $(wildcard dv/tb/*.svh) $(RTL_SRCS) | netlist-check
	@test "$(UNIT)" != nh_smt || { echo "netlist-unit-test: UNIT must name a unit"; exit 1; }
	@grep -qx "rtl/$(UNIT).sv" $(RTL_F) || { echo "netlist-unit-test: rtl/$(UNIT).sv is not in $(RTL_F)"; exit 1; }
	@mkdir -p $(NET_UNIT_DIR)
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(call NET_TIME,verilator build) $(VERILATOR) \
		$(NET_UNIT_FLAGS) $(CELL_MODELS) $(MACRO_MODELS) $(NETLIST) \
		$(filter-out rtl/$(UNIT).sv,$(RTL_SRCS)) $(TB_SRCS) -o $(NET_UNIT_BIN) \
		>$(NET_UNIT_DIR)/build.log 2>&1 || { tail -40 $(NET_UNIT_DIR)/build.log; exit 1; }
	@! grep -E "Pin not found|Operator PIN" $(NET_UNIT_DIR)/build.log || { rm -f $@; exit 1; }
	@tail -1 $(NET_UNIT_DIR)/build.log

netlist-unit-test: $(NET_UNIT_BIN)
	-@$(MAKE) --no-print-directory $(HDR_DUMP)
	$(call NET_TIME,$(NET_TEST)) $(NET_UNIT_BIN) +TEST=$(NET_TEST) +SEED=$(NET_SEED) \
		+verilator+seed+$(NET_SEED) +verilator+rand+reset+2 +HDR_DUMP=$(HDR_DUMP) \
		+WORKDIR=$(NET_UNIT_DIR) 2>&1 | tee $(NET_UNIT_DIR)/$(NET_TEST)_$(NET_SEED).log
	@grep -q "^PASS $(NET_TEST)$$" $(NET_UNIT_DIR)/$(NET_TEST)_$(NET_SEED).log
