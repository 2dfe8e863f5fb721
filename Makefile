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

VLT_LINT   := $(VERILATOR) --lint-only -Wall --top-module $(TOP)

.PHONY: all lint elab test clean

all: lint elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Every run goes ahead after a failure so that one pass reports them all.
# Verilator -Wall fails on any warning that no waiver in $(LINT_VLT) covers,
# and slang runs with -Werror.
lint:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	$(VLT_LINT) --Mdir $(BUILD)/lint/rtl $(LINT_VLT) -f $(RTL_F) || status=1; \
	$(VLT_LINT) --Mdir $(BUILD)/lint/chk --assert $(LINT_VLT) -f $(RTL_F) -f $(CHK_F) || status=1; \
	$(SLANG) -Werror --top $(TOP) -f $(RTL_F) || status=1; \
	$(SLANG) -Werror --top $(TOP) -f $(RTL_F) -f $(CHK_F) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s $(ELAB_YS)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	$(MAKE) -f dv/tb/tb.mk test
	$(MAKE) -f dv/unit/kx_spec/unit.mk test

clean:
	rm -rf $(BUILD)
