# ============================================================================
# cover.mk : Kalix-TG line, branch, toggle, expression and cover-point coverage
# ============================================================================

TG_COV_BUILD   := $(BUILD)/tg_cover
TG_COV_SRCS    := dv/tg/cover/kx_tg_cover.sv
TG_COV_EXCLUDE := dv/tg/cover/kx_tg_cov_exclude.txt
TG_COV_KNOWN   := dv/tg/known_failures.txt
TG_COV_PLAN    := dv/tg/tb/tb_top.sv dv/tg/tb/kx_tg_tb_pkg.sv

.PHONY: coverage-tg coverage-tg-report

# ----------------------------------------------------------------------------
# Data of the test runs
# ----------------------------------------------------------------------------
# make test-tg-top builds the three testbench builds with TG_TB_COVERAGE=1 in
# $(TG_COV_TB), and each of its runs leaves coverage.dat in its own run
# folder, so the report reads the runs of the test and runs nothing again.
coverage-tg:
	-@$(MAKE) --no-print-directory test-tg-top
	@$(MAKE) --no-print-directory coverage-tg-report

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# A build that failed or a suite that did not run leaves no data or no
# results, which fails the report and never gives the figures of older runs.
coverage-tg-report:
	@mkdir -p $(TG_COV_BUILD)
	@set -e; \
	 test -s $(TG_COV_TB)/results.txt || \
	   { echo "FAIL tg_coverage no run results in $(TG_COV_TB)"; exit 1; }; \
	 for build in default macro small; do \
	   ls $(TG_COV_TB)/run/$${build}__*.dir/coverage.dat > /dev/null 2>&1 || \
	     { echo "FAIL tg_coverage no data files of the $$build build in $(TG_COV_TB)/run"; exit 1; }; \
	 done; \
	 verilator_coverage --write $(TG_COV_BUILD)/merged.dat $(TG_COV_TB)/run/*.dir/coverage.dat; \
	 rm -rf $(TG_COV_BUILD)/annotate; \
	 verilator_coverage --annotate $(TG_COV_BUILD)/annotate --annotate-min 1 \
	   $(TG_COV_BUILD)/merged.dat > /dev/null; \
	 status=0; \
	 python3 dv/tg/cover/kx_tg_cov_report.py --dat $(TG_COV_BUILD)/merged.dat \
	   --exclude $(TG_COV_EXCLUDE) --cover $(TG_COV_SRCS) $(addprefix --plan ,$(TG_COV_PLAN)) \
	   --known $(TG_COV_KNOWN) --results $(TG_COV_TB)/results.txt \
	   --out $(TG_COV_BUILD)/report.txt || status=1; \
	 exit $$status
