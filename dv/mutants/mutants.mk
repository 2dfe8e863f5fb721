# ============================================================================
# mutants.mk : One-line RTL faults run against their named tests
# ============================================================================

MUT_BUILD := $(BUILD)/mutants
MUT_JOBS  ?= 2

.PHONY: mutants

mutants:
	@mkdir -p $(MUT_BUILD)
	python3 dv/mutants/kx_mutants.py --table dv/mutants/kx_mutants.csv --work $(MUT_BUILD) \
	  --jobs $(MUT_JOBS) --out $(MUT_BUILD)/results.txt
