# ============================================================================
# Makefile : Kalix-LP lint, elaboration and test targets
# ============================================================================

BUILD      := build
TOP        := kx_top
RTL_F      := rtl/kx.f
CHK_F      := rtl/kx_chk.f
LINT_VLT   := rtl/kx_lint.vlt
ELAB_YS    := syn/kx_elab.ys

VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
VERIBLE    ?= verible-verilog-format

VLT_LINT   := $(VERILATOR) --lint-only -Wall --top-module $(TOP)

# ----------------------------------------------------------------------------
# Compiler cache and job slots
# ----------------------------------------------------------------------------
# Verilator's makefiles compile through $(OBJCACHE). The cache sits in the
# build folder, so it works with an empty HOME and is kept between runs.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE          ?= ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_NOHASHDIR  ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# CI_JOBS slots are shared by every build, run and proof of make ci.
CI_JOBS ?= $(shell nproc 2> /dev/null || echo 2)

# Verible's default style is the house style. The same flags format and check.
# Verible takes more than one file only with --inplace, which --verify turns
# into a check that writes nothing.
FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2
FORMAT_FILES := $(wildcard rtl/*.v rtl/*.vh rtl/chk/*.sv dv/cover/*.sv dv/formal/*.sv dv/mutants/eq/*.sv)

.PHONY: all lint lint-lp format elab elab-lp test test-model test-unit test-top test-known test-workload \
        test-workload-full ci ci-stages ci-lint ci-elab ci-test clean

all: lint elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Every run goes ahead after a failure so that one pass reports them all.
# Verilator -Wall fails on any warning that no waiver in $(LINT_VLT) covers,
# slang runs with -Werror, and a file that Verible would change fails.
lint: lint-lp

lint-lp:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	$(VERIBLE) $(FORMAT_FLAGS) --verify --inplace $(FORMAT_FILES) || { echo "FAIL format, run make format"; status=1; }; \
	$(VLT_LINT) --Mdir $(BUILD)/lint/rtl $(LINT_VLT) -f $(RTL_F) || status=1; \
	$(VLT_LINT) --Mdir $(BUILD)/lint/chk --assert $(LINT_VLT) -f $(RTL_F) -f $(CHK_F) || status=1; \
	$(SLANG) -Werror --top $(TOP) -f $(RTL_F) || status=1; \
	$(SLANG) -Werror --top $(TOP) -f $(RTL_F) -f $(CHK_F) || status=1; \
	exit $$status

format:
	$(VERIBLE) $(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab: elab-lp

elab-lp:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s $(ELAB_YS)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Each suite leaves PASS and FAIL lines in its own results file. A failing
# test listed in dv/known_failures.txt is reported as KNOWN with its reason.
RESULTS    := $(BUILD)/results
KNOWN_LIST := dv/known_failures.txt

define collect
	@mkdir -p $(RESULTS)
	@awk 'NR == FNR { if ($$1 !~ /^#/ && NF) { name[$$1] = 1; why[$$1] = $$0 }; next } \
	     /^FAIL / && ($$2 in name) { print "KNOWN " why[$$2]; next } \
	     /^(PASS|FAIL) / { print }' $(KNOWN_LIST) $(1) > $(RESULTS)/$(2).txt
endef

test: test-model test-unit test-top test-known test-workload

test-model:
	@mkdir -p $(RESULTS)
	@if $(MAKE) --no-print-directory -f dv/model/model.mk test > $(BUILD)/model.log 2>&1; \
	 then echo "PASS model_selftest" > $(RESULTS)/model.txt; \
	 else echo "FAIL model_selftest see $(BUILD)/model.log" > $(RESULTS)/model.txt; fi
	@cat $(RESULTS)/model.txt

# Icarus on the RTL, because Verilator has two states
test-known:
	@mkdir -p $(RESULTS)
	@if $(MAKE) --no-print-directory -f dv/gl/gl.mk rsp-known > $(BUILD)/known.log 2>&1; \
	 then echo "PASS rsp_known" > $(BUILD)/known_results.txt; \
	 else echo "FAIL rsp_known see $(BUILD)/known.log" > $(BUILD)/known_results.txt; fi
	@if $(MAKE) --no-print-directory -f dv/gl/gl.mk rsp-main-x > $(BUILD)/main_x.log 2>&1; \
	 then echo "PASS rsp_main_x" >> $(BUILD)/known_results.txt; \
	 else echo "FAIL rsp_main_x see $(BUILD)/main_x.log" >> $(BUILD)/known_results.txt; fi
	$(call collect,$(BUILD)/known_results.txt,known)
	@cat $(RESULTS)/known.txt

# The kx_spec and top-level builds carry coverage, so their runs are also
# the data of make coverage. The workloads replay on the top-level build.
test-unit:
	@mkdir -p $(BUILD)/unit_spec_cov
	@rm -f $(BUILD)/unit_spec_cov/results.txt
	-@$(MAKE) --no-print-directory -f dv/unit/kx_spec/unit.mk test SPEC_COVER=1
	@test -f $(BUILD)/unit_spec_cov/results.txt || echo "FAIL unit_spec_build no results" > $(BUILD)/unit_spec_cov/results.txt
	$(call collect,$(BUILD)/unit_spec_cov/results.txt,unit_spec)

test-top:
	@mkdir -p $(BUILD)/tb_cov
	@rm -f $(BUILD)/tb_cov/results.txt
	-@$(MAKE) --no-print-directory -f dv/tb/tb.mk test TB_COVER=1
	@test -f $(BUILD)/tb_cov/results.txt || echo "FAIL tb_build no results" > $(BUILD)/tb_cov/results.txt
	$(call collect,$(BUILD)/tb_cov/results.txt,tb)

test-workload: test-top
	@mkdir -p $(BUILD)/workload
	@rm -f $(BUILD)/workload/results.txt
	-@$(MAKE) --no-print-directory -f dv/workload/workload.mk test WL_TB_COVER=1
	@test -f $(BUILD)/workload/results.txt || echo "FAIL workload_flow no results" > $(BUILD)/workload/results.txt
	$(call collect,$(BUILD)/workload/results.txt,workload)

# Whole streams, outside continuous integration, with results left in the
# workload folder only
test-workload-full:
	@$(MAKE) --no-print-directory -f dv/workload/workload.mk test WL_LIMIT=0 WL_TIMEOUT=3600

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
# Each stage adds its wall time and the CPU time of all its jobs, from the
# shell's times, to $(STAGE_TIMES).
STAGE_TIMES := $(BUILD)/stage_times.txt

define stage_time
times > $(BUILD)/times_$(1).txt; \
echo "$(1) wall $$(( $$(date +%s) - start )) s, cpu user and sys $$(tail -n 1 $(BUILD)/times_$(1).txt)" >> $(STAGE_TIMES)
endef

ci-lint:
	@mkdir -p $(RESULTS)
	@start=$$(date +%s); \
	 if $(MAKE) --no-print-directory lint > $(BUILD)/lint.log 2>&1; \
	 then echo "PASS lint" > $(RESULTS)/lint.txt; \
	 else tail -20 $(BUILD)/lint.log; echo "FAIL lint see $(BUILD)/lint.log" > $(RESULTS)/lint.txt; fi; \
	 $(call stage_time,lint)
	@cat $(RESULTS)/lint.txt

ci-elab:
	@mkdir -p $(RESULTS)
	@start=$$(date +%s); \
	 if $(MAKE) --no-print-directory elab > $(BUILD)/elab.log 2>&1; \
	 then echo "PASS elab" > $(RESULTS)/elab.txt; \
	 else tail -20 $(BUILD)/elab.log; echo "FAIL elab see $(BUILD)/elab.log" > $(RESULTS)/elab.txt; fi; \
	 $(call stage_time,elab)
	@cat $(RESULTS)/elab.txt

# The test targets write their own results files.
ci-test:
	@mkdir -p $(RESULTS)
	@start=$$(date +%s); status=0; \
	 $(MAKE) --no-print-directory test || status=$$?; \
	 $(call stage_time,test); exit $$status

# Every stage of both blocks runs in one make with CI_JOBS slots, so the
# builds, runs and proofs of all stages share the cores. The coverage reports
# read the data of the test runs and wait for them.
ci:
	@mkdir -p $(BUILD) && rm -f $(STAGE_TIMES)
	@status=0; start=$$(date +%s); \
	$(MAKE) --no-print-directory -j$(CI_JOBS) ci-stages || status=$$?; \
	$(call stage_time,ci); cat $(STAGE_TIMES); \
	cat $(RESULTS)/*.txt | awk '/^PASS /{p++} /^FAIL /{f++} /^KNOWN /{k++} \
	     END { printf "%d passed, %d failed, %d known failures\n", p, f, k }'; \
	exit $$status

# Each stage holds one slot from its start to its end, so the order below
# decides which stages share the cores first. The tests start first, because
# their workloads and the coverage report wait on their builds and runs. The
# proofs, which are many short tasks, fill the slots at the end.
ci-stages: ci-test ci-mutants ci-formal ci-lint ci-elab ci-coverage

ci-coverage: ci-test

# ----------------------------------------------------------------------------
# Synthesis and timing (outside continuous integration)
# ----------------------------------------------------------------------------
include syn/synth.mk
include syn/pnr.mk

# ----------------------------------------------------------------------------
# Coverage, formal proofs and mutants
# ----------------------------------------------------------------------------
include dv/cover/cover.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

# ----------------------------------------------------------------------------
# Kalix-UC, whose lint, elab and test runs join the targets above
# ----------------------------------------------------------------------------
include dv/uc/uc.mk
include syn/uc/synth.mk
include syn/uc/pnr.mk
include dv/uc/formal/formal.mk

# ----------------------------------------------------------------------------
# Kalix-TG, whose targets join the targets above
# ----------------------------------------------------------------------------
include dv/tg/tg.mk
include syn/tg/synth.mk

clean:
	rm -rf $(BUILD)
