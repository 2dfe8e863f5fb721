# ============================================================================
# cover.mk : Line, branch and cover-point coverage over make test
# ============================================================================

COV_BUILD   := $(BUILD)/cover
COV_TB      := $(abspath $(COV_BUILD))/tb
COV_UNIT    := $(COV_BUILD)/unit_spec
COV_DATA    := $(abspath $(COV_BUILD))/data
COV_JOBS    ?= 2
COV_TIMEOUT ?= 1800
COV_SRCS    := $(abspath dv/cover/kx_shadow.sv dv/cover/kx_cover.sv)

# Same flags as the test builds, with coverage and the cover module added.
# Low C++ optimisation keeps the instrumented build short.
COV_TB_FLAGS := --binary --timing --assert -j $(COV_JOBS) -Wno-fatal \
                --x-initial unique --x-assign unique -Irtl -Idv/tb --top-module tb_top \
                --coverage-line --coverage-user $(COV_SRCS) \
                -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_UNIT_FLAGS := --binary --assert --x-initial unique --x-assign unique -Irtl \
                  --top-module tb_kx_spec -Wno-fatal -j $(COV_JOBS) --coverage-line \
                  -o Vtb_kx_spec_bin -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: coverage coverage-build coverage-run coverage-report cov-build-tb cov-build-full \
        cov-build-small cov-run-tb cov-run-unit

coverage: coverage-run
	@$(MAKE) --no-print-directory coverage-report

# ----------------------------------------------------------------------------
# Instrumented builds
# ----------------------------------------------------------------------------
# Each run writes its own data file. The test makefiles name the binary they
# run, so a small launcher takes the binary's place and adds the file name.
define cov_launcher
	@printf '%s\n' '#!/bin/sh' \
	  'name=$$(printf "%s_" "$$@" | tr -c "A-Za-z0-9_=" "_")' \
	  'exec $(1) "$$@" +verilator+coverage+file+$(COV_DATA)/$(2)_$$name.dat' > $(3)
	@chmod +x $(3)
endef

# The test makefile does not know the cover module, so a change of it forces
# a rebuild.
coverage-build:
	@rm -rf $(COV_DATA) && mkdir -p $(COV_DATA) $(COV_TB) $(COV_UNIT)/full $(COV_UNIT)/small
	@if [ -n "$$(find $(COV_SRCS) dv/cover/cover.mk -newer $(COV_TB)/obj/kx_tb 2>/dev/null)" ]; then \
	  rm -f $(COV_TB)/obj/kx_tb; fi
	@$(MAKE) --no-print-directory -j3 cov-build-tb cov-build-full cov-build-small

cov-build-tb:
	@$(MAKE) --no-print-directory -f dv/tb/tb.mk TB_BUILD=$(COV_TB) TB_JOBS=$(COV_JOBS) \
	  TB_VFLAGS='$(COV_TB_FLAGS)' tb-build
	$(call cov_launcher,$(COV_TB)/obj/kx_tb,tb,$(COV_TB)/kx_tb_cov)

cov-build-full cov-build-small: cov-build-%:
	@rm -f $(COV_UNIT)/$*/Vtb_kx_spec
	@$(MAKE) --no-print-directory -f dv/unit/kx_spec/unit.mk SPEC_BUILD=$(COV_UNIT) \
	  SPEC_VFLAGS='$(COV_UNIT_FLAGS)' $(COV_UNIT)/$*/Vtb_kx_spec
	@test -x $(COV_UNIT)/$*/Vtb_kx_spec_bin || { echo "FAIL coverage unit build $* missing"; exit 1; }
	$(call cov_launcher,$(abspath $(COV_UNIT))/$*/Vtb_kx_spec_bin,unit_$*,$(COV_UNIT)/$*/Vtb_kx_spec)

# ----------------------------------------------------------------------------
# Runs of the test suite
# ----------------------------------------------------------------------------
# The launchers are newer than every source, so the test makefiles run them
# without rebuilding. The unit runs go beside the top-level runs.
coverage-run: coverage-build
	@rm -rf $(COV_TB)/run
	-@$(MAKE) --no-print-directory -j2 cov-run-tb cov-run-unit

cov-run-tb:
	-@$(MAKE) --no-print-directory -f dv/tb/tb.mk TB_BUILD=$(COV_TB) TB_BIN=$(COV_TB)/kx_tb_cov \
	  TB_TIMEOUT=$(COV_TIMEOUT) -j$(COV_JOBS) tb-results
	@$(MAKE) --no-print-directory -f dv/tb/tb.mk TB_BUILD=$(COV_TB) tb-collect > $(COV_BUILD)/tb_results.txt

# A unit run that leaves no results file must not let the report read the
# file of an earlier run, so the old copy is removed first.
cov-run-unit:
	@rm -f $(COV_BUILD)/unit_results.txt $(COV_UNIT)/results.txt
	-@$(MAKE) --no-print-directory -f dv/unit/kx_spec/unit.mk SPEC_BUILD=$(COV_UNIT) \
	  SPEC_VFLAGS='$(COV_UNIT_FLAGS)' UNIT_JOBS=$(COV_JOBS) unit_spec_test > $(COV_BUILD)/unit_run.log 2>&1
	@if [ -f $(COV_UNIT)/results.txt ]; then cp $(COV_UNIT)/results.txt $(COV_BUILD)/unit_results.txt; \
	 else echo "FAIL unit_spec_coverage no results, see $(COV_BUILD)/unit_run.log" > $(COV_BUILD)/unit_results.txt; fi

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
coverage-report:
	@ls $(COV_DATA)/*.dat > /dev/null 2>&1 || { echo "FAIL coverage no data files in $(COV_DATA)"; exit 1; }
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_DATA)/*.dat
	verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	@rm -rf $(COV_BUILD)/annotate
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_BUILD)/merged.dat > /dev/null
	python3 dv/cover/kx_cov_report.py --info $(COV_BUILD)/merged.info --dat $(COV_BUILD)/merged.dat \
	  --exclude dv/cover/kx_cov_exclude.txt --results $(COV_BUILD)/tb_results.txt \
	  --results $(COV_BUILD)/unit_results.txt --out $(COV_BUILD)/report.txt

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
# The PASS and FAIL lines of each target go to its results file, and a target
# that stops without one gets a FAIL line of its own.
define ci_lines
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory $(1) > $(BUILD)/$(1).log 2>&1; rc=$$?; \
	 grep -E '^(PASS|FAIL) ' $(BUILD)/$(1).log > $(RESULTS)/$(1).txt; \
	 if [ $$rc -ne 0 ] && ! grep -q '^FAIL ' $(RESULTS)/$(1).txt; then \
	   tail -20 $(BUILD)/$(1).log; echo "FAIL $(1) exit code $$rc, see $(BUILD)/$(1).log" >> $(RESULTS)/$(1).txt; fi; \
	 if [ ! -s $(RESULTS)/$(1).txt ]; then echo "FAIL $(1) no verdict, see $(BUILD)/$(1).log" > $(RESULTS)/$(1).txt; fi
	@cat $(RESULTS)/$(1).txt
endef

.PHONY: ci-coverage ci-formal ci-mutants
ci-coverage:
	$(call ci_lines,coverage)
ci-formal:
	$(call ci_lines,formal)
ci-mutants:
	$(call ci_lines,mutants)
