# ============================================================================
# cover.mk : Kalix-UC line, branch and cover-point coverage
# ============================================================================

UC_COV_BUILD   := $(BUILD)/uc_cover
UC_COV_TB      := $(BUILD)/uc_tb_cov
UC_COV_DATA    := $(UC_COV_TB)/coverage
UC_COV_SRCS    := dv/uc/cover/kx_uc_cover.sv

.PHONY: coverage-uc coverage-uc-report

# ----------------------------------------------------------------------------
# Data of the test runs
# ----------------------------------------------------------------------------
# The top-level build of make test-uc carries the coverage flags and the
# cover module, and each of its runs writes its own data file, so the report
# reads the runs of make test-uc and runs nothing again.
coverage-uc:
	-@$(MAKE) --no-print-directory test-uc-top
	@$(MAKE) --no-print-directory coverage-uc-report

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# A build that failed or a suite that did not run leaves no data or results,
# which fails the report. A run listed in the block's known-failures list is
# reported as KNOWN by the report.
coverage-uc-report:
	@mkdir -p $(UC_COV_BUILD)
	@ls $(UC_COV_DATA)/*.dat > /dev/null 2>&1 || { echo "FAIL uc_coverage no data files in $(UC_COV_DATA)"; exit 1; }
	@test -s $(UC_COV_TB)/results.txt || { echo "FAIL uc_coverage no run results in $(UC_COV_TB)"; exit 1; }
	@$(MAKE) --no-print-directory -f dv/uc/tb/tb.mk UC_TB_COVER=1 uc-tb-collect > $(UC_COV_BUILD)/tb_results.txt
	@verilator_coverage --write $(UC_COV_BUILD)/merged.dat $(UC_COV_DATA)/*.dat
	@verilator_coverage --write-info $(UC_COV_BUILD)/merged.info $(UC_COV_BUILD)/merged.dat
	@rm -rf $(UC_COV_BUILD)/annotate
	@verilator_coverage --annotate $(UC_COV_BUILD)/annotate --annotate-min 1 $(UC_COV_BUILD)/merged.dat > /dev/null
	@python3 dv/uc/cover/kx_uc_cov_report.py --info $(UC_COV_BUILD)/merged.info --dat $(UC_COV_BUILD)/merged.dat \
	  --exclude dv/uc/cover/kx_uc_cov_exclude.txt --cover $(UC_COV_SRCS) \
	  --known dv/uc/known_failures.txt --results $(UC_COV_BUILD)/tb_results.txt \
	  --out $(UC_COV_BUILD)/report.txt
