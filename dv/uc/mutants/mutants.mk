# ============================================================================
# mutants.mk : Kalix-UC one-line RTL faults run against their named tests
# ============================================================================

UC_MUT_BUILD   := $(BUILD)/uc_mutants
MUT_JOBS       ?= 2
UC_MUT_TIMEOUT ?= 300

.PHONY: mutants-uc

# Copies and their builds are removed before each campaign, and the compiler
# cache is kept.
mutants-uc:
	@mkdir -p $(UC_MUT_BUILD)
	@rm -rf $(UC_MUT_BUILD)/base $(UC_MUT_BUILD)/schema_* $(UC_MUT_BUILD)/m[0-9]*
	@command -v python3 > /dev/null || { echo "FAIL uc_mutants python3 not found"; exit 1; }
	+@python3 dv/uc/mutants/kx_uc_mutants.py --table dv/uc/mutants/kx_uc_mutants.csv --work $(UC_MUT_BUILD) \
	  --jobs $(MUT_JOBS) --run-timeout $(UC_MUT_TIMEOUT) --out $(UC_MUT_BUILD)/results.txt
