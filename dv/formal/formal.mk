# Formal proofs

.PHONY: formal

FORMAL_JOBS ?= 2

formal:
	@python3 dv/formal/run_formal.py --jobs $(FORMAL_JOBS) --work $(BUILD_DIR)/formal
