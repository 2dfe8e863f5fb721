# ============================================================================
# synth.mk : Kalix-UC synthesis and static timing targets
# ============================================================================

UC_SYNTH_DIR ?= build/uc_synth
FLOW_HOME    ?= /opt/orfs/flow
YOSYS        ?= yosys
STA          ?= sta

.PHONY: synth-uc synth-uc-units

# ----------------------------------------------------------------------------
# Full-size netlist with the RAM macros and setup timing
# ----------------------------------------------------------------------------
synth-uc:
	@mkdir -p $(UC_SYNTH_DIR)
	TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) KX_OUT=$(UC_SYNTH_DIR) $(YOSYS) -q \
	  -l $(UC_SYNTH_DIR)/kx_uc_top_synth.log -c syn/uc/kx_uc_synth.tcl
	@status=0; \
	FLOW_HOME=$(FLOW_HOME) KX_NETLIST=$(UC_SYNTH_DIR)/kx_uc_top.v $(STA) -no_init -no_splash \
	  -exit syn/uc/kx_uc_sta.tcl > $(UC_SYNTH_DIR)/kx_uc_top_sta.rpt 2>&1 || status=$$?; \
	grep '^Error' $(UC_SYNTH_DIR)/kx_uc_top_sta.rpt; \
	grep '^SUMMARY' $(UC_SYNTH_DIR)/kx_uc_top_sta.rpt | sed 's/^SUMMARY //'; \
	grep -q '^SUMMARY result' $(UC_SYNTH_DIR)/kx_uc_top_sta.rpt || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Cell count per unit
# ----------------------------------------------------------------------------
# Units are kept as modules so stat can count them. The netlist is not timed.
synth-uc-units:
	@mkdir -p $(UC_SYNTH_DIR)
	TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) KX_OUT=$(UC_SYNTH_DIR) KX_KEEP_UNITS=1 $(YOSYS) -q \
	  -l $(UC_SYNTH_DIR)/kx_uc_top_units_synth.log -c syn/uc/kx_uc_synth.tcl
	@grep -E '^=== |cells$$|DFF|fakeram' $(UC_SYNTH_DIR)/kx_uc_top_units_stat.txt
