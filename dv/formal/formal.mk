# ============================================================================
# formal.mk : SymbiYosys proofs of kx_top at the formal size
# ============================================================================

FV_BUILD   := $(BUILD)/formal
FV_SBY     := dv/formal/kx_formal.sby
FV_TASKS   ?= log_bmc share_bmc
FV_TIMEOUT ?= 1500

.PHONY: formal

# Each task must end in PASS. A failed, undecided or timed-out task fails.
formal:
	@mkdir -p $(FV_BUILD)
	@command -v sby > /dev/null || { echo "FAIL formal sby not found"; exit 1; }
	@status=0; \
	for task in $(FV_TASKS); do \
	  rm -rf $(FV_BUILD)/$$task; \
	  start=$$(date +%s); \
	  TMPDIR=/tmp timeout $(FV_TIMEOUT) sby -f $(FV_SBY) -d $(FV_BUILD)/$$task $$task > $(FV_BUILD)/$$task.log 2>&1; \
	  rc=$$?; took=$$(( $$(date +%s) - start )); \
	  grep -E "summary: (engine|  failed|  kx|counterexample)|Assert failed|failed assertion" $(FV_BUILD)/$$task.log | sed 's/^SBY *[0-9:]* //'; \
	  if [ $$rc -eq 124 ]; then echo "FAIL formal_$$task time-out after $(FV_TIMEOUT) s"; status=1; \
	  elif grep -q "DONE (PASS, rc=0)" $(FV_BUILD)/$$task.log && [ $$rc -eq 0 ]; then echo "PASS formal_$$task $$took s"; \
	  else echo "FAIL formal_$$task rc $$rc after $$took s, see $(FV_BUILD)/$$task.log"; status=1; fi; \
	done; exit $$status
