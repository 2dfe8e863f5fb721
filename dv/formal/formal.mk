# ============================================================================
# formal.mk : SymbiYosys proofs of kx_top at the formal size
# ============================================================================

FV_BUILD   := $(BUILD)/formal
FV_SBY     := dv/formal/kx_formal.sby
FV_TASKS   ?= rewind wait log share
FV_JOBS    ?= 4
FV_TIMEOUT ?= 3660
FV_PAR      = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(FV_JOBS))

# Unbounded proofs run from their own file beside the bounded tasks
FV_PROVE   := prove_quota prove_unique prove_isolation
FV_TASKS   += $(FV_PROVE)
$(addprefix fv-task-,$(FV_PROVE)): FV_SBY := dv/formal/kx_prove.sby

# share and the prove tasks keep every input free and differ only in their
# checks, so they start from one common model built once
FV_SHARED     := share $(FV_PROVE)
FV_SHARE_IL   := $(FV_BUILD)/share_base.il
FV_SHARE_SRCS := dv/formal/kx_fv_share.ys rtl/kx.f $(wildcard rtl/*.v rtl/*.vh) dv/cover/kx_shadow.sv \
                 dv/formal/kx_fv_props.sv dv/formal/kx_fv_inv.sv dv/formal/kx_fv_top.sv
$(addprefix fv-task-,$(FV_SHARED)): $(FV_SHARE_IL)

.PHONY: formal formal-lp fv-runs

formal: formal-lp

# Tasks run side by side, each under its own time-out, and leave a result
# file each. Every task must end in PASS, so a failed, undecided or timed-out
# task fails the target.
formal-lp:
	@command -v sby > /dev/null || { echo "FAIL formal sby not found"; exit 1; }
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $(FV_PAR) fv-runs; \
	echo "formal wall time $$(( $$(date +%s) - start )) s"
	@status=0; \
	for task in $(FV_TASKS); do \
	  if [ -s $(FV_BUILD)/$$task.result ]; then cat $(FV_BUILD)/$$task.result; \
	  else echo "FAIL formal_$$task no result"; status=1; fi; \
	  grep -q '^PASS ' $(FV_BUILD)/$$task.result 2> /dev/null || status=1; \
	done; exit $$status

fv-runs: $(addprefix fv-task-,$(FV_TASKS))

# Full forms of the bounded tasks that make formal runs shortened, outside
# continuous integration
FV_FULL_TASKS := rewind_full

.PHONY: formal-full
formal-full:
	@$(MAKE) --no-print-directory formal-lp FV_TASKS="$(FV_FULL_TASKS)" FV_TIMEOUT=7260

# A model that fails to build is left missing, so each task that reads it
# fails with its own result line.
$(FV_SHARE_IL): $(FV_SHARE_SRCS)
	@mkdir -p $(FV_BUILD)
	@rm -f $@
	@TMPDIR=/tmp timeout $(FV_TIMEOUT) $(YOSYS) -ql $(FV_BUILD)/share_base.log -s dv/formal/kx_fv_share.ys -b rtlil \
	  -o $@.tmp && mv $@.tmp $@ || echo "common model failed, see $(FV_BUILD)/share_base.log"

# Each task carries its own sby time-out. The outer one is longer and only
# catches a hung sby.
fv-task-%:
	@mkdir -p $(FV_BUILD)
	@rm -rf $(FV_BUILD)/$* $(FV_BUILD)/$*.result
	@start=$$(date +%s); \
	TMPDIR=/tmp timeout -k 10 $(FV_TIMEOUT) sby -f $(FV_SBY) -d $(FV_BUILD)/$* $* > $(FV_BUILD)/$*.log 2>&1; \
	rc=$$?; took=$$(( $$(date +%s) - start )); \
	grep -E "summary: (engine|  failed)|Assert failed|failed assertion|TIMEOUT" $(FV_BUILD)/$*.log | sed 's/^SBY *[0-9:]* //'; \
	if [ $$rc -eq 124 ] || grep -q "DONE (TIMEOUT" $(FV_BUILD)/$*.log; then \
	  echo "FAIL formal_$* time-out after $$took s" > $(FV_BUILD)/$*.result; \
	elif grep -q "DONE (PASS, rc=0)" $(FV_BUILD)/$*.log && [ $$rc -eq 0 ]; then \
	  echo "PASS formal_$* $$took s" > $(FV_BUILD)/$*.result; \
	else \
	  echo "FAIL formal_$* rc $$rc after $$took s, see $(FV_BUILD)/$*.log" > $(FV_BUILD)/$*.result; \
	fi
