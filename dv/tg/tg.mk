# ============================================================================
# tg.mk : Kalix-TG lint, elaboration, test, coverage and mutant targets
# ============================================================================

BUILD       ?= build
RESULTS     ?= $(BUILD)/results
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
VERIBLE     ?= verible-verilog-format
FLOW_HOME   ?= /opt/orfs/flow

TG_TOP      := kx_tg_top
TG_RTL_F    := rtl/tg/kx_tg.f
TG_CHK_F    := rtl/tg/kx_tg_chk.f
TG_LINT_VLT := rtl/tg/kx_tg_lint.vlt
TG_ELAB_TCL := syn/tg/kx_tg_elab.tcl
TG_MACRO_V  := $(wildcard dv/tg/macro/*.v)

# Sizes of the formal proofs
TG_SMALL    := FTQ_DEPTH=4 IDX_W=3 BASE_W=4 HIST_W=5 LEN1=2 LEN2=3 LEN3=5 LEN4=8
TG_SMALL_V  := $(addprefix -G,$(TG_SMALL))
TG_SMALL_S  := $(addprefix -G ,$(TG_SMALL))

TG_FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2
TG_FORMAT_FILES := $(wildcard rtl/tg/*.v rtl/tg/*.vh rtl/tg/chk/*.sv dv/tg/formal/*.sv)

TG_VLT_LINT := $(VERILATOR) --lint-only -Wall --top-module $(TG_TOP) $(TG_LINT_VLT)
TG_SLANG    := $(SLANG) -Werror --top $(TG_TOP)

.PHONY: lint-tg elab-tg test-tg test-tg-model test-tg-unit test-tg-top test-tg-workload \
        test-tg-workload-full formal-tg

lint: lint-tg
elab: elab-tg
test: test-tg
coverage-reports: coverage-tg-report
mutants: mutants-tg

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Shipped builds: simulation with and without checkers, the macro build on
# the behavioural macro models, and the small build of the proofs with
# checkers. Each run is a target of its own, so the runs take separate job
# slots, and each leaves a PASS or FAIL line. lint-tg fails on any FAIL or
# missing line after every run has ended, and a missing macro model fails
# the macro runs.
#
# -fno-dfg-peephole skips the DFG peephole optimisation, which took two
# thirds of every Verilator run on this design and issues no warning. The
# cycle breaking of DFG still runs, so combinational loops are judged as in
# the simulation build.
TG_LINT_RUNS := format vlt_rtl vlt_chk vlt_macro vlt_small slang_rtl slang_chk slang_macro slang_small
TG_VLT_RUN   := $(TG_VLT_LINT) -fno-dfg-peephole

TG_LINT_format      = $(VERIBLE) $(TG_FORMAT_FLAGS) --verify --inplace $(TG_FORMAT_FILES)
TG_LINT_vlt_rtl     = $(TG_VLT_RUN) --Mdir $(BUILD)/tg_lint/rtl -f $(TG_RTL_F)
TG_LINT_vlt_chk     = $(TG_VLT_RUN) --Mdir $(BUILD)/tg_lint/chk --assert -f $(TG_RTL_F) -f $(TG_CHK_F)
TG_LINT_vlt_macro   = $(TG_VLT_RUN) --Mdir $(BUILD)/tg_lint/macro -DKX_TG_MACRO -f $(TG_RTL_F) $(TG_MACRO_V)
TG_LINT_vlt_small   = $(TG_VLT_RUN) --Mdir $(BUILD)/tg_lint/small --assert $(TG_SMALL_V) -f $(TG_RTL_F) -f $(TG_CHK_F)
TG_LINT_slang_rtl   = $(TG_SLANG) -f $(TG_RTL_F)
TG_LINT_slang_chk   = $(TG_SLANG) -f $(TG_RTL_F) -f $(TG_CHK_F)
TG_LINT_slang_macro = $(TG_SLANG) -DKX_TG_MACRO -f $(TG_RTL_F) $(TG_MACRO_V)
TG_LINT_slang_small = $(TG_SLANG) $(TG_SMALL_S) -f $(TG_RTL_F) -f $(TG_CHK_F)

.PHONY: $(addprefix tg-lint-,$(TG_LINT_RUNS))

lint-tg: $(addprefix tg-lint-,$(TG_LINT_RUNS))
	@status=0; \
	for run in $(TG_LINT_RUNS); do \
	  line=$$(cat $(BUILD)/tg_lint/$$run.result 2> /dev/null); \
	  case "$$line" in PASS*) ;; *) status=1; cat $(BUILD)/tg_lint/$$run.log 2> /dev/null; \
	    echo "$${line:-FAIL tg_lint_$$run no result}" ;; esac; \
	done; exit $$status

# The result file is removed first, so a run that cannot start leaves none.
$(addprefix tg-lint-,$(TG_LINT_RUNS)): tg-lint-%:
	@mkdir -p $(BUILD)/tg_lint
	@rm -f $(BUILD)/tg_lint/$*.result
	@if $(TG_LINT_$*) > $(BUILD)/tg_lint/$*.log 2>&1; \
	 then echo "PASS tg_lint_$*" > $(BUILD)/tg_lint/$*.result; \
	 else echo "FAIL tg_lint_$*, see $(BUILD)/tg_lint/$*.log" > $(BUILD)/tg_lint/$*.result; fi

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab-tg:
	@mkdir -p $(BUILD)/tg_elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/tg_elab/yosys.log -c $(TG_ELAB_TCL)
	TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) KX_TG_MACRO=1 $(YOSYS) -q -l $(BUILD)/tg_elab/yosys_macro.log -c $(TG_ELAB_TCL)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Each suite leaves PASS and FAIL lines in its own results file, collected
# into $(RESULTS)/tg_<suite>.txt. A failing test listed in the block's
# known-failures list is reported as KNOWN with its reason, and a suite that
# leaves no results is a FAIL line.
TG_KNOWN_LIST  := dv/tg/known_failures.txt
TG_UNIT_MKS    := $(wildcard dv/tg/unit/*/unit.mk)
TG_MODEL_MK    := dv/tg/model/model.mk
TG_TB_MK       := dv/tg/tb/tb.mk
TG_MODEL_RES   := $(BUILD)/tg_model/results.txt
TG_COV_TB      := $(BUILD)/tg_cover/tb
TG_TB_RES      := $(TG_COV_TB)/results.txt

TG_KNOWN_FILE   = $(if $(wildcard $(TG_KNOWN_LIST)),$(TG_KNOWN_LIST),/dev/null)

# The list is told apart by name, because it may be empty or absent.
define tg_collect
	@mkdir -p $(RESULTS)
	@awk -v known=$(TG_KNOWN_FILE) \
	     'FILENAME == known { if ($$1 !~ /^#/ && NF) { name[$$1] = 1; why[$$1] = $$0 }; next } \
	     /^FAIL / && ($$2 in name) { print "KNOWN " why[$$2]; next } \
	     /^(PASS|FAIL) / { print }' $(TG_KNOWN_FILE) $(1) > $(RESULTS)/$(2).txt
	@cat $(RESULTS)/$(2).txt
endef

test-tg: test-tg-model test-tg-unit test-tg-top test-tg-workload

test-tg-model:
	@mkdir -p $(BUILD)/tg_model
	@rm -f $(TG_MODEL_RES)
	-@test -f $(TG_MODEL_MK) && $(MAKE) --no-print-directory -f $(TG_MODEL_MK) test > $(BUILD)/tg_model.log 2>&1
	@test -s $(TG_MODEL_RES) || \
	  echo "FAIL tg_model_selftest no results, see $(BUILD)/tg_model.log" > $(TG_MODEL_RES)
	$(call tg_collect,$(TG_MODEL_RES),tg_model)

# A unit testbench dv/tg/unit/<unit>/unit.mk leaves its lines in
# $(BUILD)/tg_<unit>/results.txt. The units build and run side by side.
TG_UNITS := $(foreach mk,$(TG_UNIT_MKS),$(notdir $(patsubst %/,%,$(dir $(mk)))))

test-tg-unit: $(addprefix tg-unit-,$(TG_UNITS))
	@mkdir -p $(BUILD)/tg_unit
	@for unit in $(TG_UNITS); do \
	  if [ -s $(BUILD)/tg_$$unit/results.txt ]; then cat $(BUILD)/tg_$$unit/results.txt; \
	  else echo "FAIL tg_unit_$$unit no results, see $(BUILD)/tg_unit/$$unit.log"; fi; \
	done > $(BUILD)/tg_unit/results.txt
	@test -s $(BUILD)/tg_unit/results.txt || \
	  echo "FAIL tg_unit no unit testbench found" > $(BUILD)/tg_unit/results.txt
	$(call tg_collect,$(BUILD)/tg_unit/results.txt,tg_unit)

tg-unit-%:
	@mkdir -p $(BUILD)/tg_unit
	@rm -f $(BUILD)/tg_$*/results.txt
	-@$(MAKE) --no-print-directory -f dv/tg/unit/$*/unit.mk test > $(BUILD)/tg_unit/$*.log 2>&1

# The three builds carry coverage in a folder of their own, so the runs of
# the test are also the data of make coverage-tg.
test-tg-top:
	@mkdir -p $(TG_COV_TB)
	@rm -f $(TG_TB_RES)
	-@test -f $(TG_TB_MK) && $(MAKE) --no-print-directory -f $(TG_TB_MK) test TG_TB_COVERAGE=1 \
	  TG_TB_BUILD=$(abspath $(TG_COV_TB)) > $(BUILD)/tg_tb.log 2>&1
	@test -s $(TG_TB_RES) || \
	  echo "FAIL tg_tb no results, see $(BUILD)/tg_tb.log" > $(TG_TB_RES)
	$(call tg_collect,$(TG_TB_RES),tg_tb)

# ----------------------------------------------------------------------------
# Workloads
# ----------------------------------------------------------------------------
# The short form runs in CI, and the whole streams in test-tg-workload-full.
TG_WL_MK  := dv/tg/workload/workload.mk
TG_WL_RES := $(BUILD)/tg_workload/results.txt

# The replay uses the default coverage build of the top-level tests, so it
# waits for them instead of building a plain one.
TG_WL_TB := TGW_TB_COVER=1 TGW_TB_BUILD=$(abspath $(TG_COV_TB))

test-tg-workload: test-tg-top
	@mkdir -p $(BUILD)/tg_workload
	@rm -f $(TG_WL_RES)
	-@test -f $(TG_WL_MK) && $(MAKE) --no-print-directory -f $(TG_WL_MK) test $(TG_WL_TB) \
	  > $(BUILD)/tg_workload.log 2>&1
	@test -s $(TG_WL_RES) || \
	  echo "FAIL tg_workload no results, see $(BUILD)/tg_workload.log" > $(TG_WL_RES)
	$(call tg_collect,$(TG_WL_RES),tg_workload)

test-tg-workload-full:
	@$(MAKE) --no-print-directory -f $(TG_WL_MK) test-full $(TG_WL_TB)

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
include dv/tg/formal/hist.mk
include dv/tg/formal/top.mk

formal: formal-tg

formal-tg:
	@status=0; \
	$(MAKE) --no-print-directory formal-tg-hist || status=1; \
	$(MAKE) --no-print-directory formal-tg-top || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Coverage and mutants
# ----------------------------------------------------------------------------
include dv/tg/cover/cover.mk
include dv/tg/mutants/mutants.mk
