# ============================================================================
# cover.mk : Line, branch and cover-point coverage over make test
# ============================================================================

COV_BUILD   := $(BUILD)/cover
COV_TB      := $(BUILD)/tb_cov
COV_UNIT    := $(BUILD)/unit_spec_cov
COV_DIRS    := $(COV_TB)/coverage $(COV_UNIT)/coverage
COV_TOGGLE  := $(BUILD)/tb_small_toggle
COV_TG_ARGS := TB_SIZE=small TB_TOGGLE=1

# Short form of the toggle runs, chosen so that every unexcluded toggle point
# of the full form is toggled once more. A run on the toggle build is as slow
# as one at full size, so the whole suite on it would add about nine CPU
# minutes to the coverage runs and report.
COV_TOGGLE_TESTS := log_room__1 alloc_beside_invert__1 rand_init__2 rand_init__3 reset_first_cycle__1 \
                    orphan__1 regs__1 rewind_full__1 rsp_both_one_entry_taken__1 toggle_domains__1 \
                    toggle_limits__1 toggle_owner__1 toggle_overflow_pair__1 toggle_age__1

.PHONY: coverage coverage-reports coverage-report test-toggle coverage-toggle-full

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
# Toggle build
# ----------------------------------------------------------------------------
# Toggle and expression coverage come from a build of their own at the small
# size of dv/tb/tb.mk, which holds every unit. At full size the points would
# be about 30 times as many. The short form runs as part of make test.
test: test-toggle

test-toggle:
	@mkdir -p $(COV_TOGGLE)
	@rm -f $(COV_TOGGLE)/results.txt
	-@$(MAKE) --no-print-directory -f dv/tb/tb.mk test $(COV_TG_ARGS) TB_TESTS="$(COV_TOGGLE_TESTS)" \
	    > $(BUILD)/tb_toggle.log 2>&1
	@test -f $(COV_TOGGLE)/results.txt || echo "FAIL tb_toggle_build no results" > $(COV_TOGGLE)/results.txt
	$(call collect,$(COV_TOGGLE)/results.txt,tb_toggle)
	@cat $(RESULTS)/tb_toggle.txt

# Full form, outside continuous integration: every run of test-small
coverage-toggle-full:
	-@$(MAKE) --no-print-directory -f dv/tb/tb.mk test-small TB_TOGGLE=1 > $(BUILD)/tb_toggle.log 2>&1
	@$(MAKE) --no-print-directory coverage-report

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# Both suites must have left their results and data, so a build that failed
# or a suite that did not run is a failure and never a figure of older runs.
coverage-report:
	@mkdir -p $(COV_BUILD)
	@for dir in $(COV_DIRS) $(COV_TOGGLE)/coverage; do \
	  ls $$dir/*.dat > /dev/null 2>&1 || { echo "FAIL coverage no data files in $$dir"; exit 1; }; \
	 done
	@for file in $(COV_TB)/results.txt $(COV_UNIT)/results.txt $(COV_TOGGLE)/results.txt; do \
	  test -s $$file || { echo "FAIL coverage no run results in $$file"; exit 1; }; \
	 done
	verilator_coverage --write $(COV_BUILD)/merged.dat $(addsuffix /*.dat,$(COV_DIRS))
	verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	@rm -rf $(COV_BUILD)/annotate
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_BUILD)/merged.dat > /dev/null
	verilator_coverage --write $(COV_BUILD)/toggle.dat $(COV_TOGGLE)/coverage/*.dat
	@rm -rf $(COV_BUILD)/annotate_toggle
	verilator_coverage --annotate $(COV_BUILD)/annotate_toggle --annotate-min 1 $(COV_BUILD)/toggle.dat > /dev/null
	python3 dv/cover/kx_cov_report.py --info $(COV_BUILD)/merged.info --dat $(COV_BUILD)/merged.dat \
	  --toggle $(COV_BUILD)/toggle.dat --exclude dv/cover/kx_cov_exclude.txt --results $(COV_TB)/results.txt \
	  --results $(COV_UNIT)/results.txt --results $(COV_TOGGLE)/results.txt --known dv/known_failures.txt \
	  --out $(COV_BUILD)/report.txt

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
