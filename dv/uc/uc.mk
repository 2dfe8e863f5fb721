# ============================================================================
# uc.mk : Kalix-UC lint, elaboration and test targets
# ============================================================================

UC_TOP      := kx_uc_top
UC_RTL_F    := rtl/uc/kx_uc.f
UC_CHK_F    := rtl/uc/kx_uc_chk.f
UC_LINT_VLT := rtl/uc/kx_uc_lint.vlt
UC_ELAB_TCL := syn/uc/kx_uc_elab.tcl

FLOW_HOME   ?= /opt/orfs/flow
UC_MACRO_V  := $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x256.sv \
               $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_64x256.sv

UC_VLT_LINT := $(VERILATOR) --lint-only -Wall --top-module $(UC_TOP) $(UC_LINT_VLT)

.PHONY: lint-uc elab-uc test-uc test-uc-model test-uc-unit test-uc-top

lint: lint-uc
elab: elab-uc
test: test-uc
coverage-reports: coverage-uc-report
formal: formal-uc
mutants: mutants-uc

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Shipped builds: the simulation build with and without checkers, the macro
# build at full size and at 8 sets (64 words), and the 2-set build of the
# proofs. Each run is a target of its own, so the runs take separate job
# slots, and each leaves a PASS or FAIL line. lint-uc fails on any FAIL or
# missing line after every run has ended.
UC_LINT_RUNS := vlt_rtl vlt_chk vlt_small vlt_macro vlt_macro64 \
                slang_rtl slang_chk slang_small slang_macro slang_macro64

UC_LINT_vlt_rtl       = $(UC_VLT_LINT) --Mdir $(BUILD)/uc_lint/rtl -f $(UC_RTL_F)
UC_LINT_vlt_chk       = $(UC_VLT_LINT) --Mdir $(BUILD)/uc_lint/chk --assert -f $(UC_RTL_F) -f $(UC_CHK_F)
UC_LINT_vlt_small     = $(UC_VLT_LINT) --Mdir $(BUILD)/uc_lint/small --assert -GSETS=2 -f $(UC_RTL_F) -f $(UC_CHK_F)
UC_LINT_vlt_macro     = $(UC_VLT_LINT) --Mdir $(BUILD)/uc_lint/macro -DKX_UC_RAM_MACRO -f $(UC_RTL_F) $(UC_MACRO_V)
UC_LINT_vlt_macro64   = $(UC_VLT_LINT) --Mdir $(BUILD)/uc_lint/macro64 -DKX_UC_RAM_MACRO -GSETS=8 -f $(UC_RTL_F) $(UC_MACRO_V)
UC_LINT_slang_rtl     = $(SLANG) -Werror --top $(UC_TOP) -f $(UC_RTL_F)
UC_LINT_slang_chk     = $(SLANG) -Werror --top $(UC_TOP) -f $(UC_RTL_F) -f $(UC_CHK_F)
UC_LINT_slang_small   = $(SLANG) -Werror --top $(UC_TOP) -GSETS=2 -f $(UC_RTL_F) -f $(UC_CHK_F)
UC_LINT_slang_macro   = $(SLANG) -Werror --top $(UC_TOP) -DKX_UC_RAM_MACRO -f $(UC_RTL_F) $(UC_MACRO_V)
UC_LINT_slang_macro64 = $(SLANG) -Werror --top $(UC_TOP) -DKX_UC_RAM_MACRO -GSETS=8 -f $(UC_RTL_F) $(UC_MACRO_V)

.PHONY: $(addprefix uc-lint-,$(UC_LINT_RUNS))

lint-uc: $(addprefix uc-lint-,$(UC_LINT_RUNS))
	@status=0; \
	for run in $(UC_LINT_RUNS); do \
	  line=$$(cat $(BUILD)/uc_lint/$$run.result 2> /dev/null); \
	  case "$$line" in PASS*) ;; *) status=1; cat $(BUILD)/uc_lint/$$run.log 2> /dev/null; \
	    echo "$${line:-FAIL uc_lint_$$run no result}" ;; esac; \
	done; exit $$status

# The result file is removed first, so a run that cannot start leaves none.
$(addprefix uc-lint-,$(UC_LINT_RUNS)): uc-lint-%:
	@mkdir -p $(BUILD)/uc_lint
	@rm -f $(BUILD)/uc_lint/$*.result
	@if $(UC_LINT_$*) > $(BUILD)/uc_lint/$*.log 2>&1; \
	 then echo "PASS uc_lint_$*" > $(BUILD)/uc_lint/$*.result; \
	 else echo "FAIL uc_lint_$*, see $(BUILD)/uc_lint/$*.log" > $(BUILD)/uc_lint/$*.result; fi

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab-uc:
	@mkdir -p $(BUILD)/uc_elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/uc_elab/yosys.log -c $(UC_ELAB_TCL)
	TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) KX_UC_MACRO=1 $(YOSYS) -q -l $(BUILD)/uc_elab/yosys_macro.log -c $(UC_ELAB_TCL)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Each suite leaves PASS and FAIL lines in its own results file, collected
# into $(RESULTS)/uc_<suite>.txt. A failing test listed in the block's
# known-failures list is reported as KNOWN with its reason.
UC_KNOWN_LIST  := dv/uc/known_failures.txt
UC_UNIT_MKS    := $(wildcard dv/uc/unit/*/unit.mk)
UC_TB_MK       := dv/uc/tb/tb.mk
UC_TB_RESULTS  ?= $(BUILD)/uc_tb_cov/results.txt

UC_KNOWN_FILE   = $(if $(wildcard $(UC_KNOWN_LIST)),$(UC_KNOWN_LIST),/dev/null)

# The list is told apart by name, because it may be empty or absent.
define uc_collect
	@mkdir -p $(RESULTS)
	@awk -v known=$(UC_KNOWN_FILE) \
	     'FILENAME == known { if ($$1 !~ /^#/ && NF) { name[$$1] = 1; why[$$1] = $$0 }; next } \
	     /^FAIL / && ($$2 in name) { print "KNOWN " why[$$2]; next } \
	     /^(PASS|FAIL) / { print }' $(UC_KNOWN_FILE) $(1) > $(RESULTS)/$(2).txt
	@cat $(RESULTS)/$(2).txt
endef

test-uc: test-uc-model test-uc-unit test-uc-top

test-uc-model:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/uc_model/results.txt
	-@$(MAKE) --no-print-directory -f dv/uc/model/model.mk test > $(BUILD)/uc_model.log 2>&1
	@test -s $(BUILD)/uc_model/results.txt || \
	  { mkdir -p $(BUILD)/uc_model; echo "FAIL uc_model_selftest no results, see $(BUILD)/uc_model.log" > $(BUILD)/uc_model/results.txt; }
	$(call uc_collect,$(BUILD)/uc_model/results.txt,uc_model)

# A unit testbench dv/uc/unit/<unit>/unit.mk leaves its lines in
# $(BUILD)/uc_<unit>/results.txt. The units build and run side by side.
UC_UNITS       := $(foreach mk,$(UC_UNIT_MKS),$(notdir $(patsubst %/,%,$(dir $(mk)))))

test-uc-unit: $(addprefix uc-unit-,$(UC_UNITS))
	@mkdir -p $(BUILD)/uc_unit
	@for unit in $(UC_UNITS); do \
	  if [ -s $(BUILD)/uc_$$unit/results.txt ]; then cat $(BUILD)/uc_$$unit/results.txt; \
	  else echo "FAIL uc_unit_$$unit no results, see $(BUILD)/uc_unit/$$unit.log"; fi; \
	done > $(BUILD)/uc_unit/results.txt
	$(call uc_collect,$(BUILD)/uc_unit/results.txt,uc_unit)

uc-unit-%:
	@mkdir -p $(BUILD)/uc_unit
	@rm -f $(BUILD)/uc_$*/results.txt
	-@$(MAKE) --no-print-directory -f dv/uc/unit/$*/unit.mk test > $(BUILD)/uc_unit/$*.log 2>&1

# The top-level build carries coverage, so its runs are also the data of
# make coverage. The workloads replay on it. Its results take the model
# self-test line from the run of test-uc-model.
test-uc-top: test-uc-model
	@mkdir -p $(BUILD)
	@rm -f $(UC_TB_RESULTS)
	-@test -f $(UC_TB_MK) && $(MAKE) --no-print-directory -f $(UC_TB_MK) test UC_TB_COVER=1 UC_TB_MODEL_TEST=0 \
	    > $(BUILD)/uc_tb.log 2>&1
	@test -s $(UC_TB_RESULTS) || \
	  { mkdir -p $(dir $(UC_TB_RESULTS)); echo "FAIL uc_tb no results, see $(BUILD)/uc_tb.log" > $(UC_TB_RESULTS); }
	$(call uc_collect,$(UC_TB_RESULTS),uc_tb)

# Workload replay, which reuses the coverage build of the top-level tests
UCW_TB_COVER := 1
include dv/uc/workload/workload.mk

test-uc: test-uc-workload
test-uc-workload: test-uc-top

# Coverage and mutants, which join the repository's coverage-reports and
# mutants targets
include dv/uc/cover/cover.mk
include dv/uc/mutants/mutants.mk
