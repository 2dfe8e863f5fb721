# ============================================================================
# cover.mk : Kalix-UC line, branch and cover-point coverage
# ============================================================================

UC_COV_BUILD   := $(BUILD)/uc_cover
UC_COV_TB      := $(BUILD)/uc_tb_cov
UC_COV_DATA    := $(UC_COV_TB)/coverage
UC_COV_SRCS    := dv/uc/cover/kx_uc_cover.sv
UC_COV_TOGGLE  := $(BUILD)/uc_tb/small_toggle
UC_COV_TG_ARGS := UC_TB_SIZE=small UC_TB_TOGGLE=1

# Short form of the toggle runs, chosen so that every unexcluded toggle point
# of the full form is toggled once more. The full form runs the whole test
# list, and its runs and their report took about six times the CPU time
# of these.
UC_COV_TOGGLE_TESTS := reset_ignore__2 toggle_fill_full__1 epoch_wrap__1 mode_back_to_back__2 inv_sixteen__1 \
                       random_mode__1 random_mode__3 random__5

.PHONY: coverage-uc coverage-uc-report test-uc-toggle coverage-uc-toggle-full

# ----------------------------------------------------------------------------
# Data of the test runs
# ----------------------------------------------------------------------------
# The top-level build of make test-uc carries the coverage flags and the
# cover module, and each of its runs writes its own data file. So does the
# toggle build below, so the report reads the runs of make test-uc and runs
# nothing again.
coverage-uc:
	-@$(MAKE) --no-print-directory test-uc-top test-uc-toggle
	@$(MAKE) --no-print-directory coverage-uc-report

# ----------------------------------------------------------------------------
# Toggle build
# ----------------------------------------------------------------------------
# Toggle and expression coverage come from a build of their own at 2 sets,
# which holds every unit, and the short form runs on it as part of make
# test-uc. At 32 sets the points of the line metadata and the data RAM would
# be 16 times as many.
test-uc: test-uc-toggle

test-uc-toggle:
	@$(MAKE) --no-print-directory uc-toggle-runs UC_COV_TG_RUNS="$(UC_COV_TOGGLE_TESTS)"
	$(call uc_collect,$(UC_COV_TOGGLE)/results.txt,uc_tb_toggle)

# Full form, outside continuous integration. The list comes one run a line
# and is joined, because a newline would split the recipe of uc-toggle-runs.
coverage-uc-toggle-full:
	@$(MAKE) --no-print-directory uc-toggle-runs UC_COV_TG_RUNS="$$($(MAKE) --no-print-directory -s -f $(UC_TB_MK) \
	    uc-tb-list UC_TB_SIZE=small | tr '\n' ' ')"
	@$(MAKE) --no-print-directory coverage-uc-report

.PHONY: uc-toggle-runs
uc-toggle-runs:
	@mkdir -p $(UC_COV_TOGGLE)
	@rm -rf $(UC_COV_TOGGLE)/run $(UC_COV_TOGGLE)/coverage $(UC_COV_TOGGLE)/results.txt
	-@$(MAKE) --no-print-directory -f $(UC_TB_MK) uc-tb-build $(UC_COV_TG_ARGS) > $(BUILD)/uc_tb_toggle.log 2>&1
	-@$(MAKE) --no-print-directory -f $(UC_TB_MK) $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j2) \
	    uc-tb-results $(UC_COV_TG_ARGS) UC_TB_TESTS="$(UC_COV_TG_RUNS)" >> $(BUILD)/uc_tb_toggle.log 2>&1
	@$(MAKE) --no-print-directory -f $(UC_TB_MK) uc-tb-collect $(UC_COV_TG_ARGS) UC_TB_TESTS="$(UC_COV_TG_RUNS)" \
	    > $(UC_COV_TOGGLE)/results.txt

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# A build that failed or a suite that did not run leaves no data or results,
# which fails the report. A run listed in the block's known-failures list is
# reported as KNOWN by the report.
coverage-uc-report:
	@mkdir -p $(UC_COV_BUILD)
	@for dir in $(UC_COV_DATA) $(UC_COV_TOGGLE)/coverage; do \
	  ls $$dir/*.dat > /dev/null 2>&1 || { echo "FAIL uc_coverage no data files in $$dir"; exit 1; }; \
	 done
	@for dir in $(UC_COV_TB) $(UC_COV_TOGGLE); do \
	  test -s $$dir/results.txt || { echo "FAIL uc_coverage no run results in $$dir"; exit 1; }; \
	 done
	@$(MAKE) --no-print-directory -f dv/uc/tb/tb.mk UC_TB_COVER=1 uc-tb-collect > $(UC_COV_BUILD)/tb_results.txt
	@verilator_coverage --write $(UC_COV_BUILD)/merged.dat $(UC_COV_DATA)/*.dat
	@verilator_coverage --write-info $(UC_COV_BUILD)/merged.info $(UC_COV_BUILD)/merged.dat
	@rm -rf $(UC_COV_BUILD)/annotate
	@verilator_coverage --annotate $(UC_COV_BUILD)/annotate --annotate-min 1 $(UC_COV_BUILD)/merged.dat > /dev/null
	@verilator_coverage --write $(UC_COV_BUILD)/toggle.dat $(UC_COV_TOGGLE)/coverage/*.dat
	@rm -rf $(UC_COV_BUILD)/annotate_toggle
	@verilator_coverage --annotate $(UC_COV_BUILD)/annotate_toggle --annotate-min 1 $(UC_COV_BUILD)/toggle.dat > /dev/null
	@python3 dv/uc/cover/kx_uc_cov_report.py --info $(UC_COV_BUILD)/merged.info --dat $(UC_COV_BUILD)/merged.dat \
	  --toggle $(UC_COV_BUILD)/toggle.dat --exclude dv/uc/cover/kx_uc_cov_exclude.txt --cover $(UC_COV_SRCS) \
	  --known dv/uc/known_failures.txt --results $(UC_COV_BUILD)/tb_results.txt \
	  --results $(UC_COV_TOGGLE)/results.txt \
	  --out $(UC_COV_BUILD)/report.txt
