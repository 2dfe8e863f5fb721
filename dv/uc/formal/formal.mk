# ============================================================================
# formal.mk : SymbiYosys proofs of kx_uc_top at 2 sets
# ============================================================================

UC_FV_BUILD   := $(BUILD)/uc_formal
UC_FV_SBY     := dv/uc/formal/kx_uc_prove.sby
UC_FV_TASKS   ?= partition unique whole inv stale fresh rsp held reach_port reach_run
UC_FV_JOBS    ?= 4
UC_FV_TIMEOUT ?= 2160

# Concurrent forms of the properties, bound into the top-level bench at the
# size of the proofs
UC_FV_SIM       := $(UC_FV_BUILD)/sim
UC_FV_SIM_TESTS ?= random__1 random__2 random__3 random_bp__1 random_bp__2 random_mode__1 \
                   random_mode__2 random_small_set__1 partition__1 partition_t1__1 \
                   inv_multiline_hit__1 inv_during_install__1 inv_commit_cycle__1 \
                   replace_held__1 both_threads_set__1 mode_change_install__1 \
                   rsp_full_3line__1 redirect_stages__1 redirect_release__1 flush_install__1 \
                   epoch_wrap__1 reset_traffic__1
UC_FV_SIM_SRCS  := -f rtl/uc/kx_uc.f -f rtl/uc/kx_uc_chk.f dv/uc/formal/kx_uc_fv_props.sv

.PHONY: formal-uc formal-uc-prove formal-uc-sim uc-fv-runs uc-fv-sim-runs

UC_FV_PAR = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(UC_FV_JOBS))

# Every task must end in PASS, so a failed, undecided or timed-out task
# fails the target, and so does a bench run without a PASS line.
define uc_fv_prove_check
	@status=0; \
	for task in $(UC_FV_TASKS); do \
	  if [ -s $(UC_FV_BUILD)/$$task.result ]; then cat $(UC_FV_BUILD)/$$task.result; \
	  else echo "FAIL formal_uc_$$task no result"; status=1; fi; \
	  grep -q '^PASS ' $(UC_FV_BUILD)/$$task.result 2> /dev/null || status=1; \
	done; exit $$status
endef

define uc_fv_sim_check
	@status=0; \
	for run in $(UC_FV_SIM_TESTS); do \
	  name=$$(echo $$run | sed 's/__\([0-9]*\)$$/_s\1/'); \
	  if [ -s $(UC_FV_SIM)/run/$$run.result ]; then line=$$(cat $(UC_FV_SIM)/run/$$run.result); \
	  else line="FAIL $$name no result, see $(UC_FV_SIM)/make.log"; fi; \
	  case "$$line" in PASS*) ;; *) status=1 ;; esac; \
	  echo "$$line" | sed 's/^\(PASS\|FAIL\) /\1 formal_uc_sim_/'; \
	done; exit $$status
endef

# The proofs and the bench run side by side, each task and run in a job slot
# of its own, and both are checked once every run has ended.
formal-uc: uc-fv-runs uc-fv-sim-runs
	@$(MAKE) --no-print-directory -s formal-uc-prove-check formal-uc-sim-check -k

formal-uc-prove: uc-fv-runs
	$(uc_fv_prove_check)

formal-uc-sim: uc-fv-sim-runs
	$(uc_fv_sim_check)

.PHONY: formal-uc-prove-check formal-uc-sim-check
formal-uc-prove-check:
	$(uc_fv_prove_check)

formal-uc-sim-check:
	$(uc_fv_sim_check)

uc-fv-runs:
	@command -v sby > /dev/null || { echo "FAIL formal_uc sby not found"; exit 1; }
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $(UC_FV_PAR) $(addprefix uc-fv-task-,$(UC_FV_TASKS)); \
	echo "formal_uc wall time $$(( $$(date +%s) - start )) s"

# Each task carries the sby time-out of its file. The outer one is longer
# and only catches a hung sby.
uc-fv-task-%:
	@mkdir -p $(UC_FV_BUILD)
	@rm -rf $(UC_FV_BUILD)/$* $(UC_FV_BUILD)/$*.result
	@start=$$(date +%s); \
	TMPDIR=/tmp timeout -k 10 $(UC_FV_TIMEOUT) sby -f $(UC_FV_SBY) -d $(UC_FV_BUILD)/$* $* > $(UC_FV_BUILD)/$*.log 2>&1; \
	rc=$$?; took=$$(( $$(date +%s) - start )); \
	grep -E "summary: (engine|  failed)|Assert failed|Unreached cover|TIMEOUT" $(UC_FV_BUILD)/$*.log | sed 's/^SBY *[0-9:]* //'; \
	if [ $$rc -eq 124 ] || grep -q "DONE (TIMEOUT" $(UC_FV_BUILD)/$*.log; then \
	  echo "FAIL formal_uc_$* time-out after $$took s" > $(UC_FV_BUILD)/$*.result; \
	elif grep -q "DONE (PASS, rc=0)" $(UC_FV_BUILD)/$*.log && [ $$rc -eq 0 ]; then \
	  echo "PASS formal_uc_$* $$took s" > $(UC_FV_BUILD)/$*.result; \
	else \
	  echo "FAIL formal_uc_$* rc $$rc after $$took s, see $(UC_FV_BUILD)/$*.log" > $(UC_FV_BUILD)/$*.result; \
	fi

# The bench runs its own build in a folder of this target, and a run
# without a result counts as a failure.
uc-fv-sim-runs:
	@rm -rf $(UC_FV_SIM)/run
	@mkdir -p $(UC_FV_SIM)
	@if [ dv/uc/formal/kx_uc_fv_props.sv -nt $(UC_FV_SIM)/obj/kx_uc_tb ]; then rm -f $(UC_FV_SIM)/obj/kx_uc_tb; fi
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f dv/uc/tb/tb.mk uc-tb-build UC_TB_SIZE=small \
	    UC_TB_BUILD=$(abspath $(UC_FV_SIM)) UC_TB_DUT_SRCS="$(UC_FV_SIM_SRCS)" > $(UC_FV_SIM)/make.log 2>&1; \
	$(MAKE) --no-print-directory -f dv/uc/tb/tb.mk $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j2) uc-tb-results UC_TB_SIZE=small \
	    UC_TB_BUILD=$(abspath $(UC_FV_SIM)) UC_TB_DUT_SRCS="$(UC_FV_SIM_SRCS)" \
	    UC_TB_TESTS="$(UC_FV_SIM_TESTS)" >> $(UC_FV_SIM)/make.log 2>&1; \
	echo "formal_uc_sim wall time $$(( $$(date +%s) - start )) s"
