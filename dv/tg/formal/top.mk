# ============================================================================
# top.mk : SymbiYosys proofs of kx_tg_top at the small size
# ============================================================================

TG_FV_TOP_MK      := $(lastword $(MAKEFILE_LIST))
TG_FV_TOP_BUILD   := build/tg_formal
TG_FV_TOP_SBY     := dv/tg/formal/kx_tg_top.sby
TG_FV_TOP_TASKS   := lookup_write record folds reach
TG_FV_TOP_PROVE   := lookup_write record folds
TG_FV_TOP_JOBS    ?= 2
TG_FV_TOP_TIMEOUT ?= 660
TG_FV_TOP_PAR      = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(TG_FV_TOP_JOBS))

# Solver of each task
TG_FV_TOP_SOLVER_lookup_write := yices-smt2
TG_FV_TOP_SOLVER_record       := yices-smt2
TG_FV_TOP_SOLVER_folds        := bitwuzla
TG_FV_TOP_SOLVER_reach        := boolector

.PHONY: formal-tg-top

# Under a parent make the tasks take its job slots, and alone at most two
# run at once. Every task must end in PASS, so a failed, undecided or
# timed-out task, a missing tool or a missing result fails the target.
formal-tg-top:
	@mkdir -p $(TG_FV_TOP_BUILD)
	@rm -f $(addprefix $(TG_FV_TOP_BUILD)/,$(addsuffix .result,$(TG_FV_TOP_TASKS)))
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(TG_FV_TOP_MK) $(TG_FV_TOP_PAR) \
	  $(addprefix tg-fv-top-,$(TG_FV_TOP_TASKS)); \
	echo "formal_tg_top wall time $$(( $$(date +%s) - start )) s"
	@status=0; \
	for task in $(TG_FV_TOP_TASKS); do \
	  if [ -s $(TG_FV_TOP_BUILD)/$$task.result ]; then cat $(TG_FV_TOP_BUILD)/$$task.result; \
	  else echo "FAIL formal_tg_$$task no result"; status=1; fi; \
	  grep -q '^PASS ' $(TG_FV_TOP_BUILD)/$$task.result 2> /dev/null || status=1; \
	done; exit $$status

# Each task carries its own sby time-out, and the outer one only catches a
# hung sby. A proof task passes only on a k-induction proof, never on a
# bounded result.
tg-fv-top-%:
	@dir=$(TG_FV_TOP_BUILD)/$*; log=$$dir.log; result=$$dir.result; \
	rm -rf $$dir $$log $$result; \
	if ! command -v sby > /dev/null; then \
	  echo "FAIL formal_tg_$* sby not found" > $$result; exit 0; \
	fi; \
	if ! command -v $(TG_FV_TOP_SOLVER_$*) > /dev/null; then \
	  echo "FAIL formal_tg_$* $(TG_FV_TOP_SOLVER_$*) not found" > $$result; exit 0; \
	fi; \
	start=$$(date +%s); \
	TMPDIR=/tmp timeout -k 10 $(TG_FV_TOP_TIMEOUT) sby -f $(TG_FV_TOP_SBY) -d $$dir $* > $$log 2>&1; \
	rc=$$?; took=$$(( $$(date +%s) - start )); \
	proof=yes; \
	case " $(TG_FV_TOP_PROVE) " in \
	  *" $* "*) grep -q "successful proof by k-induction" $$log || proof=no ;; \
	esac; \
	if [ $$rc -eq 124 ] || grep -q "DONE (TIMEOUT" $$log; then \
	  echo "FAIL formal_tg_$* time-out after $$took s" > $$result; \
	elif [ $$rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" $$log && [ $$proof = yes ]; then \
	  echo "PASS formal_tg_$* $$took s" > $$result; \
	else \
	  echo "FAIL formal_tg_$* rc $$rc after $$took s, see $$log" > $$result; \
	fi
