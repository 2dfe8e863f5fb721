# ============================================================================
# cover.mk : Line, branch and cover-point coverage over make test
# ============================================================================

COV_BUILD   := $(BUILD)/cover
COV_TB      := $(BUILD)/tb_cov
COV_UNIT    := $(BUILD)/unit_spec_cov
COV_DIRS    := $(COV_TB)/coverage $(COV_UNIT)/coverage

.PHONY: coverage coverage-reports coverage-report

# ----------------------------------------------------------------------------
# Data of the test runs
# ----------------------------------------------------------------------------
# The top-level and kx_spec builds of make test carry the coverage flags and
# the cover module, and each of their runs writes its own data file, so the
# reports read the runs of make test and run nothing again. make coverage
# runs the tests first, and coverage-reports reads the data as it stands.
coverage:
	-@$(MAKE) --no-print-directory test
	@$(MAKE) --no-print-directory coverage-reports

coverage-reports: coverage-report

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# Both suites must have left their results and data, so a build that failed
# or a suite that did not run is a failure and never a figure of older runs.
coverage-report:
	@mkdir -p $(COV_BUILD)
	@for dir in $(COV_DIRS); do \
	  ls $$dir/*.dat > /dev/null 2>&1 || { echo "FAIL coverage no data files in $$dir"; exit 1; }; \
	 done
	@for file in $(COV_TB)/results.txt $(COV_UNIT)/results.txt; do \
	  test -s $$file || { echo "FAIL coverage no run results in $$file"; exit 1; }; \
	 done
	verilator_coverage --write $(COV_BUILD)/merged.dat $(addsuffix /*.dat,$(COV_DIRS))
	verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	@rm -rf $(COV_BUILD)/annotate
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_BUILD)/merged.dat > /dev/null
	python3 dv/cover/kx_cov_report.py --info $(COV_BUILD)/merged.info --dat $(COV_BUILD)/merged.dat \
	  --exclude dv/cover/kx_cov_exclude.txt --results $(COV_TB)/results.txt \
	  --results $(COV_UNIT)/results.txt --out $(COV_BUILD)/report.txt

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
# The PASS and FAIL lines of each target go to its results file, and a target
# that stops without one gets a FAIL line of its own.
define ci_lines
	@mkdir -p $(RESULTS)
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory $(1) > $(BUILD)/$(1).log 2>&1; rc=$$?; \
	 grep -E '^(PASS|FAIL) ' $(BUILD)/$(1).log > $(RESULTS)/$(1).txt; \
	 if [ $$rc -ne 0 ] && ! grep -q '^FAIL ' $(RESULTS)/$(1).txt; then \
	   tail -20 $(BUILD)/$(1).log; echo "FAIL $(1) exit code $$rc, see $(BUILD)/$(1).log" >> $(RESULTS)/$(1).txt; fi; \
	 if [ ! -s $(RESULTS)/$(1).txt ]; then echo "FAIL $(1) no verdict, see $(BUILD)/$(1).log" > $(RESULTS)/$(1).txt; fi; \
	 $(call stage_time,$(1))
	@cat $(RESULTS)/$(1).txt
endef

.PHONY: ci-coverage ci-formal ci-mutants
ci-coverage:
	$(call ci_lines,coverage-reports)
ci-formal:
	$(call ci_lines,formal)
ci-mutants:
	$(call ci_lines,mutants)
