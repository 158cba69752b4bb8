# Formal property targets, included by the top Makefile
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROPS := reg_state commit_order store_conservation sb_order reconfig_bound reconfig_stop
FORMAL_RUN := formal/run_prop.sh
# Properties run at once. Each takes up to two cores while its simulation builds.
FORMAL_JOBS ?= 1

# The deep register-state BMC, outside CI. A run that reaches the limit fails.
FORMAL_DEEP_TIMEOUT ?= 5400
# The register-state induction, outside CI. UNKNOWN or the limit fails.
FORMAL_INDUCT_TIMEOUT ?= 1800
FORMAL_INDUCT_DIR = $(abspath $(FORMAL_DIR))/reg_state_induct

.PHONY: formal formal-deep formal-induct

formal-deep:
	@mkdir -p $(FORMAL_DIR)
	FORMAL_TIMEOUT=$(FORMAL_DEEP_TIMEOUT) $(FORMAL_RUN) reg_state_deep $(FORMAL_DIR)

# The harness's SVA run belongs to make formal and formal-deep, so this
# target runs the proof alone
formal-induct:
	@mkdir -p $(FORMAL_DIR); rm -rf $(FORMAL_INDUCT_DIR); start=$$(date +%s); \
	(cd formal && timeout $(FORMAL_INDUCT_TIMEOUT) sby -f -d $(FORMAL_INDUCT_DIR) reg_state_induct.sby) \
		>$(FORMAL_DIR)/reg_state_induct.log 2>&1; \
	status=$$(awk '{print $$1; exit}' $(FORMAL_INDUCT_DIR)/status 2>/dev/null); \
	[ -n "$$status" ] || status=TIMEOUT; \
	echo "reg_state_induct     proof $$status $$(($$(date +%s) - start))s wall"; \
	[ "$$status" = PASS ]

ifdef PROP
formal:
	$(FORMAL_RUN) $(PROP) $(FORMAL_DIR)
else
# Every property runs even after a failure, and the target fails at the end
formal:
	@mkdir -p $(FORMAL_DIR); rm -f $(FORMAL_DIR)/*/result.txt; start=$$(date +%s); \
	printf '%s\n' $(FORMAL_PROPS) | xargs -P $(FORMAL_JOBS) -I{} $(FORMAL_RUN) {} $(FORMAL_DIR) >/dev/null; \
	status=$$?; \
	for prop in $(FORMAL_PROPS); do \
		cat $(FORMAL_DIR)/$$prop/result.txt 2>/dev/null || { echo "$$prop: no result"; status=1; }; \
	done; \
	awk -v wall=$$(($$(date +%s) - start)) '{cpu += $$8} END {printf "formal: %d s wall, %d s cpu\n", wall, cpu}' \
		$(FORMAL_DIR)/*/result.txt; \
	exit $$status
endif
