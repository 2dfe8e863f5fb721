# ============================================================================
# gl.mk : Gate-level checks of the layout-size netlist
# ============================================================================

FLOW_HOME  ?= /opt/orfs/flow
GL_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
GL_BUILD   := $(GL_ROOT)/build/gl
GL_NETLIST ?= $(GL_ROOT)/build/pnr/results/asap7/kx_top/base/1_2_yosys.v
GL_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
IVERILOG   ?= iverilog
VVP        ?= vvp

YOSYS      ?= yosys

GL_RESET_MODELS := $(wildcard $(GL_CELLS)/*RVT*.v) $(GL_CELLS)/empty.v
GL_LIB_DIR      := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GL_LIBS         := $(GL_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(GL_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(GL_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   $(GL_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   $(GL_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
GL_FLAT         := $(GL_BUILD)/kx_top_flat.v

.PHONY: gl-reset gl-reset-control gl-flat gl-top rsp-known rsp-main-x

# ----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# ----------------------------------------------------------------------------
# Icarus reports the edge-sensitive ifnone paths of the flop models as not
# supported and ignores them. Only the exit code and the PASS line count.
gl-reset:
	@mkdir -p $(GL_BUILD)
	@test -f $(GL_NETLIST) || { echo "FAIL gl_reset no netlist $(GL_NETLIST)"; exit 1; }
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(GL_RESET_MODELS))" || \
	  { echo "FAIL gl_reset no cell models in $(GL_CELLS)"; exit 1; }
	@$(IVERILOG) -g2005 -I$(GL_ROOT)/rtl -s gl_reset_tb -o $(GL_BUILD)/reset.vvp \
	  $(GL_ROOT)/dv/gl/gl_reset_tb.v $(GL_NETLIST) $(GL_RESET_MODELS) > $(GL_BUILD)/reset_build.log 2>&1 || \
	  { cat $(GL_BUILD)/reset_build.log; echo "FAIL gl_reset build"; exit 1; }
	@status=0; timeout 600 $(VVP) -n $(GL_BUILD)/reset.vvp > $(GL_BUILD)/reset.log 2>&1 || status=$$?; \
	grep -E '^(ERROR|PASS|FAIL) ' $(GL_BUILD)/reset.log; \
	test $$status -eq 0 && grep -q '^PASS gl_reset' $(GL_BUILD)/reset.log

# ----------------------------------------------------------------------------
# Reset check against a forced unknown ready
# ----------------------------------------------------------------------------
# A copy of the bench carries a deliberate test fault, which forces
# s_req_ready to x from the rise of rst_n to the next rising edge. The target
# passes only when that copy fails, and only on cycle 1.
GL_CONTROL_TB := $(GL_BUILD)/gl_reset_control_tb.v

gl-reset-control:
	@mkdir -p $(GL_BUILD)
	@test -f $(GL_NETLIST) || { echo "FAIL gl_reset_control no netlist $(GL_NETLIST)"; exit 1; }
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(GL_RESET_MODELS))" || \
	  { echo "FAIL gl_reset_control no cell models in $(GL_CELLS)"; exit 1; }
	@sed '/^endmodule/,$$d' $(GL_ROOT)/dv/gl/gl_reset_tb.v > $(GL_CONTROL_TB)
	@printf '%s\n' \
	  "  // Deliberate test fault" \
	  "  initial begin" \
	  "    @(posedge rst_n);" \
	  "    force s_req_ready = 1'bx;" \
	  "    @(posedge clk);" \
	  "    release s_req_ready;" \
	  "  end" \
	  "" \
	  "endmodule" >> $(GL_CONTROL_TB)
	@test $$(grep -c '^endmodule' $(GL_CONTROL_TB)) -eq 1 || { echo "FAIL gl_reset_control copy not built"; exit 1; }
	@$(IVERILOG) -g2005 -I$(GL_ROOT)/rtl -s gl_reset_tb -o $(GL_BUILD)/reset_control.vvp \
	  $(GL_CONTROL_TB) $(GL_NETLIST) $(GL_RESET_MODELS) > $(GL_BUILD)/reset_control_build.log 2>&1 || \
	  { cat $(GL_BUILD)/reset_control_build.log; echo "FAIL gl_reset_control build"; exit 1; }
	@status=0; timeout 600 $(VVP) -n $(GL_BUILD)/reset_control.vvp > $(GL_BUILD)/reset_control.log 2>&1 || status=$$?; \
	log=$(GL_BUILD)/reset_control.log; \
	grep -E '^(ERROR|PASS|FAIL) ' $$log; \
	if test $$status -eq 0 && grep -q '^FAIL gl_reset 2 errors$$' $$log && \
	   grep -q '^ERROR cycle 1 after reset: control output unknown ' $$log && \
	   grep -q '^ERROR cycle 1 after reset: s_req_ready not low after reset ' $$log && \
	   test $$(grep -c '^ERROR ' $$log) -eq 2; then \
	  echo "PASS gl_reset_control the forced copy failed on cycle 1 alone"; \
	else \
	  echo "FAIL gl_reset_control the forced copy did not fail as expected"; exit 1; \
	fi

# ----------------------------------------------------------------------------
# Netlist in generic gates for Verilator
# ----------------------------------------------------------------------------
# Verilator cannot read the UDP flops of the cell models, so every cell is
# replaced by its Liberty function and the netlist is flattened.
gl-flat: $(GL_FLAT)

$(GL_FLAT): $(GL_NETLIST)
	@mkdir -p $(GL_BUILD)
	@for lib in $(GL_LIBS); do test -f $$lib || { echo "FAIL gl_flat no $$lib"; exit 1; }; done
	TMPDIR=/tmp $(YOSYS) -q -l $(GL_BUILD)/flat.log -p "$(foreach lib,$(GL_LIBS),read_liberty -ignore_miss_func $(lib);) \
	  read_verilog $(GL_NETLIST); hierarchy -check -top kx_top; flatten -noscopeinfo; opt_clean; \
	  check -assert; write_verilog -noattr $@"

# ----------------------------------------------------------------------------
# Top-level random test on the netlist
# ----------------------------------------------------------------------------
# The bench is built at the layout size, reads the ports alone and passes no
# parameter to the DUT, because the netlist has none.
GL_TB_TESTS ?= random__1

# A bench without these options would test the RTL instead, so their absence
# fails the check, and so does a missing results file.
gl-top: $(GL_FLAT)
	@grep -q 'TB_DUT_SRCS' $(GL_ROOT)/dv/tb/tb.mk && grep -q 'TB_PORTS_ONLY' $(GL_ROOT)/dv/tb/tb.mk || \
	  { echo "FAIL gl_top the bench has no ports-only or DUT source option"; exit 1; }
	@rm -f $(GL_BUILD)/tb/results.txt
	@echo "NOTE gl_top the netlist holds no kx_top_chk, so protocol flags are not counted"
	@$(MAKE) --no-print-directory -C $(GL_ROOT) -f dv/tb/tb.mk test TB_NAME=gl/tb \
	  TB_SIZE=small TB_PORTS_ONLY=1 TB_DUT_PARAMS=0 TB_CHECKER=0 \
	  TB_DUT_SRCS=$(GL_FLAT) TB_TESTS="$(GL_TB_TESTS)"
	@test -f $(GL_BUILD)/tb/results.txt || { echo "FAIL gl_top no results"; exit 1; }

# ----------------------------------------------------------------------------
# Known response fields under unknown main inputs, on the RTL in Icarus
# ----------------------------------------------------------------------------
# Verilator has two states, so only a 4-state simulator shows an unknown
# main input reaching the response.
RSP_SRCS := $(addprefix $(GL_ROOT)/,$(filter-out +%,$(shell cat $(GL_ROOT)/rtl/kx.f)))

rsp-known:
	@mkdir -p $(GL_BUILD)
	@$(IVERILOG) -g2005 -I$(GL_ROOT)/rtl -s rsp_known_tb -o $(GL_BUILD)/rsp_known.vvp \
	  $(GL_ROOT)/dv/gl/rsp_known_tb.v $(RSP_SRCS) > $(GL_BUILD)/rsp_known_build.log 2>&1 || \
	  { cat $(GL_BUILD)/rsp_known_build.log; echo "FAIL rsp_known build"; exit 1; }
	@status=0; timeout 300 $(VVP) -n $(GL_BUILD)/rsp_known.vvp > $(GL_BUILD)/rsp_known.log 2>&1 || status=$$?; \
	grep -E '^(ERROR|PASS|FAIL) ' $(GL_BUILD)/rsp_known.log; \
	test $$status -eq 0 && grep -q '^PASS rsp_known' $(GL_BUILD)/rsp_known.log

# The same bench with +main_x, which ends on hits under unknown main inputs
rsp-main-x:
	@mkdir -p $(GL_BUILD)
	@$(IVERILOG) -g2005 -I$(GL_ROOT)/rtl -s rsp_known_tb -o $(GL_BUILD)/rsp_known.vvp \
	  $(GL_ROOT)/dv/gl/rsp_known_tb.v $(RSP_SRCS) > $(GL_BUILD)/rsp_known_build.log 2>&1 || \
	  { cat $(GL_BUILD)/rsp_known_build.log; echo "FAIL rsp_main_x build"; exit 1; }
	@status=0; timeout 300 $(VVP) -n $(GL_BUILD)/rsp_known.vvp +main_x > $(GL_BUILD)/rsp_main_x.log 2>&1 || status=$$?; \
	grep -E '^(ERROR|PASS|FAIL) ' $(GL_BUILD)/rsp_main_x.log; \
	test $$status -eq 0 && grep -q '^PASS rsp_main_x' $(GL_BUILD)/rsp_main_x.log
