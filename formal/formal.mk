# Formal property targets, included by the top Makefile
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROPS := reg_state commit_order store_conservation sb_order reconfig_bound
FORMAL_RUN := formal/run_prop.sh

.PHONY: formal

ifdef PROP
formal:
	$(FORMAL_RUN) $(PROP) $(FORMAL_DIR)
else
# Every property runs even after a failure, and the target fails at the end
formal:
	@status=0; for prop in $(FORMAL_PROPS); do \
		$(FORMAL_RUN) $$prop $(FORMAL_DIR) || status=1; \
	done; \
	grep -h . $(FORMAL_DIR)/*/result.txt; exit $$status
endif
