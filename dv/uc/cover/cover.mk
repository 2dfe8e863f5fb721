# ============================================================================
# cover.mk : Kalix-UC line, branch and cover-point coverage
# ============================================================================

UC_COV_BUILD   := $(BUILD)/uc_cover
UC_COV_TB      := $(abspath $(UC_COV_BUILD))/tb
UC_COV_DATA    := $(abspath $(UC_COV_BUILD))/data
UC_COV_BIN     := $(UC_COV_TB)/obj/kx_uc_tb
UC_COV_LAUNCH  := $(UC_COV_TB)/kx_uc_tb_cov
UC_COV_SRCS    := dv/uc/cover/kx_uc_cover.sv
UC_COV_TB_MK   := dv/uc/tb/tb.mk
COV_JOBS       ?= 2
UC_COV_TIMEOUT ?= 900

# Flags of the top-level test build, with coverage and the cover module
# added. Low C++ optimisation keeps the instrumented build short.
UC_COV_VFLAGS := --binary --timing --assert -j $(COV_JOBS) -Wno-fatal \
                 --x-initial unique --x-assign unique -Irtl/uc -Idv/uc/tb --top-module tb_top \
                 --coverage-line --coverage-user $(UC_COV_SRCS) \
                 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

UC_COV_TB_ARGS := --no-print-directory -f $(UC_COV_TB_MK) UC_TB_BUILD=$(UC_COV_TB) UC_TB_JOBS=$(COV_JOBS)

.PHONY: coverage-uc uc-cov-build uc-cov-run uc-cov-report uc-coverage-first

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# The test makefile knows neither the cover module nor these flags, so a
# change of either forces a rebuild. Each run writes its own data file, and
# a launcher in the place of the binary adds the file name.
uc-cov-build:
	@rm -rf $(UC_COV_DATA) && mkdir -p $(UC_COV_DATA) $(UC_COV_TB)
	@if [ -n "$$(find $(UC_COV_SRCS) dv/uc/cover/cover.mk -newer $(UC_COV_BIN) 2>/dev/null)" ]; then \
	  rm -f $(UC_COV_BIN); fi
	@$(MAKE) $(UC_COV_TB_ARGS) UC_TB_VFLAGS='$(UC_COV_VFLAGS)' uc-tb-build
	@printf '%s\n' '#!/bin/sh' \
	  'name=$$(printf "%s_" "$$@" | tr -c "A-Za-z0-9_=" "_")' \
	  'exec $(UC_COV_BIN) "$$@" +verilator+coverage+file+$(UC_COV_DATA)/tb_$$name.dat' > $(UC_COV_LAUNCH)
	@chmod +x $(UC_COV_LAUNCH)

# ----------------------------------------------------------------------------
# Runs of the top-level suite
# ----------------------------------------------------------------------------
# The launcher is newer than the binary, so the test makefile runs it
# without a rebuild. A run listed in the block's known-failures list is
# reported as KNOWN by the report.
uc-cov-run: uc-cov-build
	@rm -rf $(UC_COV_TB)/run $(UC_COV_BUILD)/tb_results.txt
	-@$(MAKE) $(UC_COV_TB_ARGS) UC_TB_BIN=$(UC_COV_LAUNCH) UC_TB_TIMEOUT=$(UC_COV_TIMEOUT) \
	  -j$(COV_JOBS) uc-tb-results
	@$(MAKE) $(UC_COV_TB_ARGS) uc-tb-collect > $(UC_COV_BUILD)/tb_results.txt

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
uc-cov-report:
	@ls $(UC_COV_DATA)/*.dat > /dev/null 2>&1 || { echo "FAIL uc_coverage no data files in $(UC_COV_DATA)"; exit 1; }
	@verilator_coverage --write $(UC_COV_BUILD)/merged.dat $(UC_COV_DATA)/*.dat
	@verilator_coverage --write-info $(UC_COV_BUILD)/merged.info $(UC_COV_BUILD)/merged.dat
	@rm -rf $(UC_COV_BUILD)/annotate
	@verilator_coverage --annotate $(UC_COV_BUILD)/annotate --annotate-min 1 $(UC_COV_BUILD)/merged.dat > /dev/null
	@python3 dv/uc/cover/kx_uc_cov_report.py --info $(UC_COV_BUILD)/merged.info --dat $(UC_COV_BUILD)/merged.dat \
	  --exclude dv/uc/cover/kx_uc_cov_exclude.txt --cover $(UC_COV_SRCS) \
	  --known dv/uc/known_failures.txt --results $(UC_COV_BUILD)/tb_results.txt \
	  --out $(UC_COV_BUILD)/report.txt

# A build that fails leaves no data, which the report turns into a FAIL line.
coverage-uc:
	@mkdir -p $(UC_COV_BUILD)
	-@$(MAKE) --no-print-directory uc-cov-run > $(UC_COV_BUILD)/run.log 2>&1 || \
	  { grep -m 20 -E '%Error|failed' $(UC_COV_BUILD)/run.log; true; }
	@$(MAKE) --no-print-directory uc-cov-report

# ----------------------------------------------------------------------------
# Coverage target of the repository
# ----------------------------------------------------------------------------
# Kalix-UC runs after the Kalix-LP test runs and before their report. A
# Kalix-UC failure stops make ahead of that report, so the report is run here
# before the failure is passed on.
coverage: uc-coverage-first

uc-coverage-first: coverage-run
	@$(MAKE) --no-print-directory coverage-uc || \
	  { $(MAKE) --no-print-directory coverage-report; exit 1; }
