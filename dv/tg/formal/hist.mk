# ============================================================================
# hist.mk : SymbiYosys proof of kx_tg_hist at the formal size
# ============================================================================

TG_FV_HIST_BUILD   := build/tg_formal
TG_FV_HIST_SBY     := dv/tg/formal/kx_tg_hist.sby
TG_FV_HIST_TASKS   := prove reach
TG_FV_HIST_TIMEOUT ?= 1000

.PHONY: formal-tg-hist

# The tasks run one after the other. Only a proof and a full cover pass, so
# a failed, undecided or timed-out task, an error and a missing tool all
# leave a FAIL line and fail the target. Each sby task holds its own
# time-out, and the outer one only catches a hung sby.
formal-tg-hist:
	@mkdir -p $(TG_FV_HIST_BUILD)
	@rm -f $(TG_FV_HIST_BUILD)/hist.result
	@if ! command -v sby > /dev/null; then \
	  echo "FAIL formal_tg_hist sby not found" > $(TG_FV_HIST_BUILD)/hist.result; \
	else \
	  status=PASS; detail=""; \
	  for task in $(TG_FV_HIST_TASKS); do \
	    dir=$(TG_FV_HIST_BUILD)/hist_$$task; log=$$dir.log; \
	    rm -rf $$dir; start=$$(date +%s); \
	    TMPDIR=/tmp timeout -k 10 $(TG_FV_HIST_TIMEOUT) sby -f $(TG_FV_HIST_SBY) -d $$dir $$task \
	      > $$log 2>&1; \
	    rc=$$?; took=$$(( $$(date +%s) - start )); \
	    if [ $$rc -eq 124 ] || grep -q "DONE (TIMEOUT" $$log; then \
	      status=FAIL; detail="$$detail, $$task time-out after $$took s"; \
	    elif [ $$rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" $$log; then \
	      detail="$$detail, $$task passed in $$took s"; \
	    else \
	      status=FAIL; detail="$$detail, $$task rc $$rc after $$took s, see $$log"; \
	    fi; \
	  done; \
	  grep -q "successful proof" $(TG_FV_HIST_BUILD)/hist_prove.log || status=FAIL; \
	  echo "$$status formal_tg_hist$$detail" | sed 's/hist, /hist /' > $(TG_FV_HIST_BUILD)/hist.result; \
	fi
	@cat $(TG_FV_HIST_BUILD)/hist.result
	@grep -q '^PASS ' $(TG_FV_HIST_BUILD)/hist.result
