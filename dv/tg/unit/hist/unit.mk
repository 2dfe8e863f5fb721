# ============================================================================
# unit.mk : kx_tg_hist unit testbench build and run
# ============================================================================

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
HIST_DIR     := dv/tg/unit/hist
HIST_BUILD   := build/tg_hist
HIST_RTL     := rtl/tg/kx_tg_hist_fold.v rtl/tg/kx_tg_hist.v
HIST_CHK     := rtl/tg/chk/kx_tg_hist_chk.sv
HIST_SRCS    := $(HIST_RTL) $(HIST_CHK) $(HIST_DIR)/tb_kx_tg_hist.sv
HIST_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))

HIST_TESTS   := reset_zero insert_counts count_three redirect_distance full_oldest same_cycle \
                both_threads back_to_back index_high wrap reset_traffic illegal_points random
HIST_SEEDS   := 1 2 3 4
HIST_TIMEOUT ?= 600
HIST_JOBS    ?= 2

# Under a parent make's job slots the build and the runs take those slots.
HIST_PAR     := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(HIST_JOBS))
HIST_PAR_V   := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j 2)

# The bench runs at the default size and at a small one, whose 64-bit buffer
# wraps every few dozen requests.
HIST_SMALL   := -GFTQ_DEPTH=8 -GIDX_W=5 -GHIST_W=6 -GLEN1=3 -GLEN2=7 -GLEN3=12 -GLEN4=30

# Warnings of the bench stay non-fatal. The RTL and checker are linted with
# -Wall by the lint target.
HIST_VFLAGS  := --binary --assert --x-initial unique --x-assign unique -Irtl/tg \
                --top-module tb_kx_tg_hist -Wno-fatal $(HIST_PAR_V) \
                --output-split-cfuncs 2000 --output-groups 2 \
                -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(HIST_BUILD)/full/Vtb_kx_tg_hist: $(HIST_SRCS)
	@mkdir -p $(@D)
	verilator $(HIST_VFLAGS) --Mdir $(@D) $(HIST_SRCS) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(HIST_BUILD)/small/Vtb_kx_tg_hist: $(HIST_SRCS)
	@mkdir -p $(@D)
	verilator $(HIST_VFLAGS) $(HIST_SMALL) --Mdir $(@D) $(HIST_SRCS) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Runs, as size__name__seed
# ----------------------------------------------------------------------------
hist_word  = $(word $(2),$(subst __, ,$(1)))
hist_label = $(call hist_word,$(1),2)$(if $(filter small,$(call hist_word,$(1),1)),_small)$(if \
             $(filter random,$(call hist_word,$(1),2)),.$(call hist_word,$(1),3))

HIST_RUNS_FULL  := $(foreach name,$(HIST_TESTS),$(foreach seed,$(if $(filter random,$(name)),$(HIST_SEEDS),1),full__$(name)__$(seed)))
HIST_RUNS_SMALL := $(patsubst full__%,small__%,$(HIST_RUNS_FULL))
HIST_RUNS       := $(HIST_RUNS_FULL) $(HIST_RUNS_SMALL)
HIST_RUN        := $(HIST_BUILD)/run
HIST_RESULTS    := $(addprefix $(HIST_RUN)/,$(addsuffix /result,$(HIST_RUNS)))

# A run counts as failed unless it prints its own PASS line and exits with
# zero, so a crash, an assertion stop or a time-out never reads as a pass.
define hist_run
	@rm -rf $(@D) && mkdir -p $(@D)
	@size=$(call hist_word,$*,1); name=$(call hist_word,$*,2); seed=$(call hist_word,$*,3); \
	 label=$(call hist_label,$*); log=$(@D)/test.log; \
	 ( cd $(@D) && exec timeout -k 10 $(HIST_TIMEOUT) $(abspath $(HIST_BUILD))/$$size/Vtb_kx_tg_hist \
	   +test=$$name +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 ) > $$log 2>&1; rc=$$?; \
	 line=$$(grep -E '^(PASS|FAIL) ' $$log | head -1); \
	 if [ $$rc -eq 124 ]; then \
	   line="FAIL $$label time-out after $(HIST_TIMEOUT) s, see $$log"; \
	 elif [ $$rc -ne 0 ] || [ -z "$$line" ]; then \
	   line="FAIL $$label exit code $$rc, see $$log"; \
	 else \
	   line=$$(echo "$$line" | sed -E "s/^(PASS|FAIL) [^ ]+/\1 $$label/"); \
	 fi; \
	 echo "$$line" > $@
endef

$(addprefix $(HIST_RUN)/,$(addsuffix /result,$(HIST_RUNS_FULL))): $(HIST_RUN)/%/result: $(HIST_BUILD)/full/Vtb_kx_tg_hist
	$(hist_run)

$(addprefix $(HIST_RUN)/,$(addsuffix /result,$(HIST_RUNS_SMALL))): $(HIST_RUN)/%/result: $(HIST_BUILD)/small/Vtb_kx_tg_hist
	$(hist_run)

# ----------------------------------------------------------------------------
# Regression
# ----------------------------------------------------------------------------
# A run that leaves no result counts as failed, and results are listed in
# test order.
.PHONY: test hist_runs
test:
	@rm -rf $(HIST_RUN) $(HIST_BUILD)/results.txt && mkdir -p $(HIST_BUILD)
	-@$(MAKE) --no-print-directory -f $(HIST_MK) -k $(HIST_PAR) hist_runs
	@for pair in $(foreach run,$(HIST_RUNS),$(run):$(call hist_label,$(run))); do \
	  dir=$(HIST_RUN)/$${pair%%:*}; \
	  line=$$(head -1 $$dir/result 2>/dev/null); \
	  case "$$line" in "PASS "*|"FAIL "*) ;; *) line="FAIL $${pair#*:} no result in $$dir";; esac; \
	  echo "$$line" | tee -a $(HIST_BUILD)/results.txt; \
	done; \
	pass=$$(grep -c '^PASS' $(HIST_BUILD)/results.txt); \
	fail=$$(grep -c '^FAIL' $(HIST_BUILD)/results.txt); \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

hist_runs: $(HIST_RESULTS)
