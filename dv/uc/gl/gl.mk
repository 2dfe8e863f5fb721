# ============================================================================
# gl.mk : Kalix-UC gate-level checks of the unit netlists
# ============================================================================

UC_GL_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
UC_GL_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))
UC_GL_BUILD   := $(UC_GL_ROOT)/build/uc_gl
FLOW_HOME     ?= /opt/orfs/flow
IVERILOG      ?= iverilog
VVP           ?= vvp
YOSYS         ?= yosys

include $(UC_GL_ROOT)/syn/uc/kx_uc_layout.mk

# Unit netlists of the flow, after synthesis (synth) or the layout (final)
UC_GL_UNITS   := tag lookup rsp fill install inval regs ram
UC_GL_STAGE   ?= synth
UC_GL_PNR     ?= $(UC_GL_ROOT)/build/uc_pnr
UC_GL_FILE    := $(if $(filter final,$(UC_GL_STAGE)),6_final.v,1_2_yosys.v)
UC_GL_NETLISTS ?= $(foreach unit,$(UC_GL_UNITS),$(UC_GL_PNR)/results/asap7/kx_uc_$(unit)/base/$(UC_GL_FILE))

# Behavioural models of the data RAM macros
UC_GL_MACRO_SRCS ?= $(wildcard $(UC_GL_ROOT)/dv/uc/macro/*.v)

UC_GL_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
UC_GL_MODELS  := $(wildcard $(UC_GL_CELLS)/*RVT*.v) $(UC_GL_CELLS)/empty.v

UC_GL_PARAMS  := SETS=$(KX_UC_LAYOUT_SETS) FILL_LINES=$(KX_UC_LAYOUT_FILL_LINES) \
                 FILL_RUNS=$(KX_UC_LAYOUT_FILL_RUNS) RSP_DEPTH=$(KX_UC_LAYOUT_RSP_DEPTH)
UC_GL_DEFINES := KX_UC_GL_SETS=$(KX_UC_LAYOUT_SETS) KX_UC_GL_FILL_LINES=$(KX_UC_LAYOUT_FILL_LINES) \
                 KX_UC_GL_FILL_RUNS=$(KX_UC_LAYOUT_FILL_RUNS) KX_UC_GL_RSP_DEPTH=$(KX_UC_LAYOUT_RSP_DEPTH)

UC_GL_TOP     := $(UC_GL_BUILD)/kx_uc_top_gl.v
UC_GL_FLAT    := $(UC_GL_BUILD)/kx_uc_top_gl_flat.v
UC_GL_WRAP    := $(UC_GL_ROOT)/dv/uc/gl/kx_uc_gl_wrap.v

# One top-level test on the netlist, with a time-out for the gate-level speed
UC_GL_TESTS   ?= random__1
UC_GL_TIMEOUT ?= 3600

.PHONY: gl-uc-all gl-uc-compose gl-uc-reset gl-uc-top

# Both checks run after a failure of the other, so one pass reports them all.
gl-uc-all: gl-uc-compose
	@test -n "$(strip $(UC_GL_MACRO_SRCS))" || { echo "FAIL gl_uc no macro models in dv/uc/macro"; exit 1; }
	@status=0; \
	$(MAKE) --no-print-directory -f $(UC_GL_MK) gl-uc-reset || status=1; \
	$(MAKE) --no-print-directory -f $(UC_GL_MK) gl-uc-top || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Netlist top
# ----------------------------------------------------------------------------
# The hierarchical top is for Icarus with the cell models, and the flat one
# in generic gates for Verilator, which cannot read the cells' UDP flops.
gl-uc-compose:
	@mkdir -p $(UC_GL_BUILD)
	@for file in $(UC_GL_NETLISTS); do \
	  test -f $$file || { echo "FAIL gl_uc no netlist $$file"; exit 1; }; \
	done
	@cd $(UC_GL_ROOT) && TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) KX_UC_GL_OUT=$(UC_GL_BUILD) \
	  KX_UC_GL_PARAMS="$(UC_GL_PARAMS)" KX_UC_GL_NETLISTS="$(UC_GL_NETLISTS)" \
	  $(YOSYS) -q -e 'Resizing cell port' -l $(UC_GL_BUILD)/compose.log -c dv/uc/gl/kx_uc_gl.tcl || \
	  { tail -5 $(UC_GL_BUILD)/compose.log; echo "FAIL gl_uc compose, see $(UC_GL_BUILD)/compose.log"; exit 1; }
	@echo "PASS gl_uc compose from $(UC_GL_STAGE) netlists"

# ----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# ----------------------------------------------------------------------------
# Icarus reports the edge-sensitive ifnone paths of the flop models as not
# supported and ignores them. Only the exit code and the PASS line count.
gl-uc-reset:
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(UC_GL_MODELS))" || \
	  { echo "FAIL gl_uc_reset no cell models in $(UC_GL_CELLS)"; exit 1; }
	@for file in $(UC_GL_MACRO_SRCS) $(UC_GL_TOP); do \
	  test -f $$file || { echo "FAIL gl_uc_reset no $$file"; exit 1; }; \
	done
	@$(IVERILOG) -g2005 -I$(UC_GL_ROOT)/rtl/uc $(addprefix -D,$(UC_GL_DEFINES)) -s kx_uc_gl_reset_tb \
	  -o $(UC_GL_BUILD)/reset.vvp $(UC_GL_ROOT)/dv/uc/gl/kx_uc_gl_reset_tb.v $(UC_GL_WRAP) $(UC_GL_TOP) \
	  $(UC_GL_NETLISTS) $(UC_GL_MODELS) $(UC_GL_MACRO_SRCS) > $(UC_GL_BUILD)/reset_build.log 2>&1 || \
	  { grep -v 'sorry' $(UC_GL_BUILD)/reset_build.log | head -20; echo "FAIL gl_uc_reset build"; exit 1; }
	@status=0; timeout 1800 $(VVP) -n $(UC_GL_BUILD)/reset.vvp > $(UC_GL_BUILD)/reset.log 2>&1 || status=$$?; \
	grep -E '^(ERROR|PASS|FAIL) ' $(UC_GL_BUILD)/reset.log; \
	test $$status -eq 0 && grep -q '^PASS gl_reset' $(UC_GL_BUILD)/reset.log

# ----------------------------------------------------------------------------
# Top-level test on the netlist in Verilator
# ----------------------------------------------------------------------------
# The bench is built at the layout size in a folder of its own, without the
# bound checkers, whose hierarchical references the netlist does not hold.
# It is built afresh, because its dependencies do not include the netlist.
UC_GL_TB      := $(UC_GL_BUILD)/tb
UC_GL_TB_ARGS := -f $(UC_GL_ROOT)/dv/uc/tb/tb.mk UC_TB_SIZE=layout UC_TB_BUILD=$(UC_GL_TB) \
                 UC_TB_TESTS="$(UC_GL_TESTS)" UC_TB_TIMEOUT=$(UC_GL_TIMEOUT) \
                 UC_TB_DUT_SRCS="$(addprefix +define+,$(UC_GL_DEFINES)) $(UC_GL_WRAP) $(UC_GL_FLAT) $(UC_GL_MACRO_SRCS)"

gl-uc-top:
	@for file in $(UC_GL_MACRO_SRCS) $(UC_GL_FLAT); do \
	  test -f $$file || { echo "FAIL gl_uc_top no $$file"; exit 1; }; \
	done
	@rm -rf $(UC_GL_TB)
	@echo "NOTE gl_uc_top the netlist holds no bound checkers, so their assertions and protocol flags are not checked"
	-@$(MAKE) --no-print-directory -C $(UC_GL_ROOT) $(UC_GL_TB_ARGS) uc-tb-build
	-@$(MAKE) --no-print-directory -C $(UC_GL_ROOT) $(UC_GL_TB_ARGS) uc-tb-results
	@$(MAKE) --no-print-directory -C $(UC_GL_ROOT) $(UC_GL_TB_ARGS) uc-tb-collect > $(UC_GL_BUILD)/top_results.txt
	@cat $(UC_GL_BUILD)/top_results.txt
	@test -s $(UC_GL_BUILD)/top_results.txt && ! grep -qv '^PASS ' $(UC_GL_BUILD)/top_results.txt
