# ============================================================================
# synth.mk : Kalix-TG synthesis and static timing targets
# ============================================================================

TG_SYNTH_DIR ?= build/tg_synth
FLOW_HOME    ?= /opt/orfs/flow
YOSYS        ?= yosys
STA          ?= sta

.PHONY: synth-tg synth-tg-units

# ----------------------------------------------------------------------------
# Full-size netlist with the RAM macros and setup timing
# ----------------------------------------------------------------------------
synth-tg:
	@mkdir -p $(TG_SYNTH_DIR)
	TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) KX_OUT=$(TG_SYNTH_DIR) $(YOSYS) -q \
	  -l $(TG_SYNTH_DIR)/kx_tg_top_synth.log -c syn/tg/kx_tg_synth.tcl
	@status=0; \
	FLOW_HOME=$(FLOW_HOME) KX_NETLIST=$(TG_SYNTH_DIR)/kx_tg_top.v $(STA) -no_init -no_splash \
	  -exit syn/tg/kx_tg_sta.tcl > $(TG_SYNTH_DIR)/kx_tg_top_sta.rpt 2>&1 || status=$$?; \
	grep '^Error' $(TG_SYNTH_DIR)/kx_tg_top_sta.rpt; \
	grep '^SUMMARY' $(TG_SYNTH_DIR)/kx_tg_top_sta.rpt | sed 's/^SUMMARY //'; \
	grep -q '^SUMMARY result' $(TG_SYNTH_DIR)/kx_tg_top_sta.rpt || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Cell count per unit
# ----------------------------------------------------------------------------
# Units are kept as modules so stat can count them. The netlist is not timed.
synth-tg-units:
	@mkdir -p $(TG_SYNTH_DIR)
	TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) KX_OUT=$(TG_SYNTH_DIR) KX_KEEP_UNITS=1 $(YOSYS) -q \
	  -l $(TG_SYNTH_DIR)/kx_tg_top_units_synth.log -c syn/tg/kx_tg_synth.tcl
	@grep -E '^=== |cells$$|DFF|fakeram|fakeregfile' $(TG_SYNTH_DIR)/kx_tg_top_units_stat.txt
