# ============================================================================
# mutants.mk : One-line RTL faults run against their named tests
# ============================================================================

MUT_BUILD   := $(BUILD)/mutants
MUT_JOBS    ?= 4
MUT_TIMEOUT ?= 600
MUT_SCHEMA  ?= 1

.PHONY: mutants mutants-lp

mutants: mutants-lp

# Copies and their builds are removed before each campaign, and the compiler
# cache is kept. The runner's builds and runs take the job slots of a parent
# make, so the recipe is marked as a recursive one. MUT_SCHEMA=0 builds every
# row from a copy of its own, as a check of the schema builds.
mutants-lp:
	@mkdir -p $(MUT_BUILD)
	@rm -rf $(MUT_BUILD)/base $(MUT_BUILD)/schema_* $(MUT_BUILD)/m[0-9]*
	@command -v python3 > /dev/null || { echo "FAIL mutants python3 not found"; exit 1; }
	+python3 dv/mutants/kx_mutants.py --table dv/mutants/kx_mutants.csv --work $(MUT_BUILD) \
	  --jobs $(MUT_JOBS) --run-timeout $(MUT_TIMEOUT) --out $(MUT_BUILD)/results.txt \
	  $(if $(filter 0,$(MUT_SCHEMA)),--no-schema)
