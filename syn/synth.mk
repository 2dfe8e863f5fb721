# ============================================================================
# synth.mk : Kalix-LP synthesis and static timing targets
# ============================================================================

SYNTH_DIR ?= build/synth
YOSYS     ?= yosys
STA       ?= sta

.PHONY: synth synth-units

# ----------------------------------------------------------------------------
# Full-size netlist and setup timing
# ----------------------------------------------------------------------------
synth:
	@mkdir -p $(SYNTH_DIR)
	TMPDIR=/tmp KX_OUT=$(SYNTH_DIR) $(YOSYS) -q -l $(SYNTH_DIR)/kx_top_synth.log -c syn/kx_synth.tcl
	@status=0; \
	KX_NETLIST=$(SYNTH_DIR)/kx_top.v $(STA) -no_init -no_splash -exit syn/kx_sta.tcl \
	  > $(SYNTH_DIR)/kx_top_sta.rpt 2>&1 || status=$$?; \
	grep '^Error' $(SYNTH_DIR)/kx_top_sta.rpt; \
	grep '^SUMMARY' $(SYNTH_DIR)/kx_top_sta.rpt | sed 's/^SUMMARY //'; \
	grep -q '^SUMMARY result' $(SYNTH_DIR)/kx_top_sta.rpt || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Cell count per unit
# ----------------------------------------------------------------------------
# Units are kept as modules so stat can count them. The netlist is not timed.
synth-units:
	@mkdir -p $(SYNTH_DIR)
	TMPDIR=/tmp KX_OUT=$(SYNTH_DIR) KX_KEEP_UNITS=1 $(YOSYS) -q \
	  -l $(SYNTH_DIR)/kx_top_units_synth.log -c syn/kx_synth.tcl
	@grep -E '^=== |cells$$|DFF' $(SYNTH_DIR)/kx_top_units_stat.txt
