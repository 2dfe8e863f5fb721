# ============================================================================
# mutants.mk : Kalix-TG one-line RTL faults run against their named tests
# ============================================================================

TG_MUT_BUILD   := $(BUILD)/tg_mut
TG_MUT_JOBS    ?= $(MUT_JOBS)
TG_MUT_TIMEOUT ?= 300
TG_MUT_FLOW    ?= schema

.PHONY: mutants-tg

# Schema copies, copies and their builds are removed before each campaign,
# and the compiler cache is kept. TG_MUT_FLOW=copy builds every row on a copy
# of its own. The runner's builds and runs take the job slots of a parent
# make, so the recipe is marked as a recursive one.
mutants-tg:
	@mkdir -p $(TG_MUT_BUILD)
	@rm -rf $(TG_MUT_BUILD)/base $(TG_MUT_BUILD)/schema_* $(TG_MUT_BUILD)/m[0-9]*
	@command -v python3 > /dev/null || { echo "FAIL tg_mutants python3 not found"; exit 1; }
	+@python3 dv/tg/mutants/kx_tg_mutants.py --table dv/tg/mutants/kx_tg_mutants.csv \
	  --work $(TG_MUT_BUILD) --jobs $(TG_MUT_JOBS) --run-timeout $(TG_MUT_TIMEOUT) --flow $(TG_MUT_FLOW) \
	  --out $(TG_MUT_BUILD)/results.txt
