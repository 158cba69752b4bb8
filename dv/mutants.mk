# Planted one-line faults, each built on a copy of rtl/ and run against its unit testbench
MUT_DIR := $(abspath $(BUILD))/mutants
MUT_JOBS ?= 2
MUT_TABLE := dv/mutants/table
MUT_WAIVERS := dv/mutants/waivers

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --table $(MUT_TABLE) --waivers $(MUT_WAIVERS) --build $(MUT_DIR) \
		--jobs $(MUT_JOBS) $(if $(MUTANT),--ids $(MUTANT))
