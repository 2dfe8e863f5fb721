# ============================================================================
# pnr.mk : Kalix-LP layout and gate-level targets
# ============================================================================

FLOW_HOME  ?= /opt/orfs/flow
PNR_DIR    ?= build/pnr
PNR_CORES  ?= 4

PNR_ROOT   := $(CURDIR)
PNR_CONFIG := $(PNR_ROOT)/syn/config.mk
PNR_FLOW   := $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(PNR_CONFIG) KX_ROOT=$(PNR_ROOT) FLOW_HOME=$(FLOW_HOME) \
              WORK_HOME=$(abspath $(PNR_DIR)) NUM_CORES=$(PNR_CORES) TMPDIR=/tmp
PNR_REPORT := $(PNR_FLOW) run RUN_SCRIPT=$(PNR_ROOT)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=kx_report

.PHONY: pnr pnr-synth pnr-report pnr-clean gl

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The layout size is checked in the netlist before the long steps start.
pnr: pnr-synth
	$(PNR_FLOW) finish
	$(PNR_REPORT)

pnr-synth:
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) synth
	KX_REPORT_SIZE_ONLY=1 $(PNR_REPORT)

pnr-report:
	$(PNR_REPORT)

pnr-clean:
	rm -rf $(PNR_DIR)

# ----------------------------------------------------------------------------
# Gate-level checks of the layout-size netlist
# ----------------------------------------------------------------------------
# Every check runs after a failure, so one pass reports them all.
GL_ARGS := GL_NETLIST=$(abspath $(PNR_DIR))/results/asap7/kx_top/base/1_2_yosys.v

gl: pnr-synth
	@status=0; \
	$(MAKE) --no-print-directory -f dv/gl/gl.mk $(GL_ARGS) gl-reset || status=1; \
	$(MAKE) --no-print-directory -f dv/gl/gl.mk $(GL_ARGS) gl-reset-control || status=1; \
	$(MAKE) --no-print-directory -f dv/gl/gl.mk $(GL_ARGS) gl-top || status=1; \
	exit $$status
