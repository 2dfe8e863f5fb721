# ============================================================================
# tb.mk : Kalix-TG top-level testbench builds and regression
# ============================================================================

TG_TB_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TG_TB_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))
TB_JOBS       ?= 2
TG_TB_TIMEOUT ?= 600
TG_TB_BUILD   ?= $(TG_TB_ROOT)/build/tg_tb
TG_TB_RUN     := $(TG_TB_BUILD)/run
TG_TB_KNOWN   := $(TG_TB_ROOT)/dv/tg/known_failures.txt

VERILATOR     ?= verilator
TG_TB_CC      ?= gcc
OBJCACHE      ?= $(shell command -v ccache 2>/dev/null)

# Under a parent make's job slots the C++ builds and the runs take those
# slots, and alone they take TB_JOBS.
TG_TB_PAR        := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(TB_JOBS))
TG_TB_BUILD_JOBS := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,--build-jobs $(TB_JOBS))

TG_MODEL_SRC  ?= $(TG_TB_ROOT)/dv/tg/model/kx_tg_model.c
TG_RTL_F      ?= rtl/tg/kx_tg.f
TG_CHK_F      ?= rtl/tg/kx_tg_chk.f

# The replay source of the workload flow is compiled into the default build
# when it is present, and only then does that build have the workload test
# mode. Without it +test=workload fails.
TG_REPLAY_SRC := $(wildcard $(TG_TB_ROOT)/dv/tg/workload/kx_tg_replay.c)

# TG_TB_COVERAGE=1 adds line and user coverage and the cover module to every
# build, and toggle and expression coverage to the small build alone, so
# each run leaves coverage.dat in its run folder. Such a build goes into a
# folder of its own, given as TG_TB_BUILD.
TG_TB_COVERAGE ?= 0
TG_TB_COV_SRCS := dv/tg/cover/kx_tg_cover.sv

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

# default  full size, behavioural storage
# macro    full size, RAM wrappers on the behavioural macro models
# small    the sizes of the formal proofs
TG_TB_CONFIGS := default macro small

TG_TB_CFG_default :=
TG_TB_CFG_macro   := +define+KX_TG_MACRO dv/tg/macro/fakeram7_256x32.v dv/tg/macro/fakeregfile_128x64.v
TG_TB_CFG_small   := -GFTQ_DEPTH=4 -GIDX_W=3 -GBASE_W=4 -GHIST_W=5 \
                     -GLEN1=2 -GLEN2=3 -GLEN3=5 -GLEN4=8

TG_MODEL_OBJ  := $(TG_TB_BUILD)/model/kx_tg_model.o
TG_REPLAY_OBJ := $(if $(TG_REPLAY_SRC),$(TG_TB_BUILD)/model/kx_tg_replay.o \
                   $(TG_TB_BUILD)/model/kx_gshare.o)

# Concurrent forms of the top-level proofs, run in every build
TG_TB_PROPS   := dv/tg/formal/kx_tg_fv_props.sv

TG_TB_OBJS_default := $(TG_MODEL_OBJ) $(TG_REPLAY_OBJ)
TG_TB_OBJS_macro   := $(TG_MODEL_OBJ)
TG_TB_OBJS_small   := $(TG_MODEL_OBJ)

TG_TB_DEF_default  := $(if $(TG_REPLAY_SRC),+define+KX_TG_TB_REPLAY)

# --timing because the directed tests are written as sequential tasks that
# wait on the clock. -Wno-fatal keeps width and style warnings of RTL under
# development from stopping the build, because the lint target enforces them.
# -O1 keeps the C++ build of the full-size design short. -fno-dfg-peephole
# skips an optimisation that took two thirds of the Verilator time of a
# full-size build and made neither the C++ compile nor the runs faster.
TG_TB_OPT    := OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1
TG_TB_XFLAGS ?=
TG_TB_VFLAGS := --binary --timing --assert $(TG_TB_BUILD_JOBS) -Wno-fatal -Wno-WIDTH -fno-dfg-peephole \
                --x-initial unique --x-assign unique \
                -Irtl/tg -Idv/tg/tb --top-module tb_top $(TG_TB_XFLAGS)

# Coverage flags per build. The constructors that register the coverage
# points are compiled at -O0, because they run once and are the largest part
# of an instrumented build.
#
# The C++ is split into functions of at most 2,000 statements and compiled
# as a few large files rather than one file per class part. Every file
# includes a precompiled header of about 100 MB, whose load cost more than
# the compile of most small files, and the huge scheduling functions compiled
# slowly at -O1.
TG_TB_COV_OPT     := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TG_TB_COV_SPLIT   := --output-split-cfuncs 2000 --output-groups 2
TG_TB_COV_default := --coverage-line --coverage-user
TG_TB_COV_macro   := --coverage-line --coverage-user
TG_TB_COV_small   := --coverage-line --coverage-user --coverage-toggle --coverage-expr

ifeq ($(TG_TB_COVERAGE),1)
tg_tb_flags = $(TG_TB_VFLAGS) $(TG_TB_COV_SPLIT) -MAKEFLAGS "$(TG_TB_COV_OPT) OBJCACHE=$(OBJCACHE)" \
              $(TG_TB_COV_$(1)) $(TG_TB_COV_SRCS)
TG_TB_COV_DEPS := $(TG_TB_ROOT)/$(TG_TB_COV_SRCS)
else
tg_tb_flags = $(TG_TB_VFLAGS) -MAKEFLAGS "$(TG_TB_OPT) OBJCACHE=$(OBJCACHE)"
TG_TB_COV_DEPS :=
endif

TG_TB_SRCS := $(wildcard $(TG_TB_ROOT)/dv/tg/tb/*.sv $(TG_TB_ROOT)/dv/tg/tb/*.svh)
TG_TB_RTL  := $(wildcard $(TG_TB_ROOT)/rtl/tg/*.v $(TG_TB_ROOT)/rtl/tg/*.vh \
                         $(TG_TB_ROOT)/rtl/tg/chk/*.sv $(TG_TB_ROOT)/rtl/tg/*.f \
                         $(TG_TB_ROOT)/dv/tg/macro/*.v)

tg_tb_bin = $(TG_TB_BUILD)/$(1)/obj/kx_tg_tb

# ----------------------------------------------------------------------------
# Test lists, as name or name__seed
# ----------------------------------------------------------------------------

TG_TB_DIRECTED := rdr_p2_point rdr_back_to_back rdr_both_threads rdr_full_ftq rdr_in_repair \
                  hist_wrap cmt_req_boundary cmt_back_to_back alloc_both_banks alloc_fail \
                  realloc_in_flight generation_alias use_alt_boundary stall_beside_repair \
                  stall_from_record use_alt_sampled_p1 repair_both_threads generation_two_bits \
                  squash_window ready_per_thread dead_record_commit cmt_cycle_reuse \
                  cmt_slot_cleared \
                  err_hist_count err_req_index err_req_live err_rdr_point err_cmt_record \
                  err_cmt_fields err_slot_off \
                  reg_reset reg_unmapped reg_counters reg_clr_collision reg_ctrl_en reg_status \
                  reset_traffic reset_ignore base_sweep both_t4 use_alt_two_up \
                  alloc_fail_both

TG_TB_RANDOM   := random__1 random__2 random__3 random__4 random_backpressure__1 \
                  random_backpressure__2 random_redirect__1 random_redirect__2 random_full__1 \
                  random_full__2 random_reset__1 random_reset__2 random_regs__1 random_regs__2 \
                  random_ready__1 random_ready__2

# Left out of the small build: cmt_req_boundary, use_alt_boundary and
# use_alt_sampled_p1 keep up to seven blocks of one thread in flight, more
# than its 4 FTQ entries. use_alt_boundary, use_alt_sampled_p1 and
# generation_two_bits need a block address that shares a base counter but
# not the T1 entry. With BASE_W=4 and IDX_W=3 none exists, because every
# change of address bits that keeps the base index keeps the T1 index.
TG_TB_SKIP_SMALL := cmt_req_boundary use_alt_boundary use_alt_sampled_p1 generation_two_bits

TG_TB_TESTS_default := $(TG_TB_DIRECTED) $(TG_TB_RANDOM)
TG_TB_TESTS_macro   := $(TG_TB_DIRECTED) random__1
TG_TB_TESTS_small   := $(filter-out $(TG_TB_SKIP_SMALL),$(TG_TB_DIRECTED)) random__1 random__2 \
                       random__3 random_backpressure__1 random_redirect__1 random_full__1 \
                       random_reset__1 random_regs__1 random_ready__1

# Long random forms, outside continuous integration
TG_TB_LONG_CYCLES := 1000000
TG_TB_LONG := random__11 random__12 random_backpressure__11 random_redirect__11 \
              random_full__11 random_reset__11 random_regs__11 random_ready__11

tg_tb_runs = $(foreach test,$(TG_TB_TESTS_$(1)),$(1)__$(test))
TG_TB_RUNS := $(foreach cfg,$(TG_TB_CONFIGS),$(call tg_tb_runs,$(cfg)))
TG_TB_RESULTS := $(addprefix $(TG_TB_RUN)/,$(addsuffix .result,$(TG_TB_RUNS)))
TG_TB_LONG_RESULTS := $(addprefix $(TG_TB_RUN)/long/default__,$(addsuffix .result,$(TG_TB_LONG)))

.PHONY: build test test-long tg-tb-results tg-tb-long-results tg-tb-list

tg-tb-list:
	@for run in $(TG_TB_RUNS); do echo $$run; done

# ----------------------------------------------------------------------------
# Build rules
# ----------------------------------------------------------------------------

build: $(foreach cfg,$(TG_TB_CONFIGS),$(call tg_tb_bin,$(cfg)))

TG_TB_CCFLAGS := -std=c99 -O2 -Wall -fPIC -I$(TG_TB_ROOT)/dv/tg/model -I$(TG_TB_ROOT)/dv/tg/workload \
                 -I$(TG_TB_ROOT)/dv/model

$(TG_MODEL_OBJ): $(TG_MODEL_SRC) $(TG_TB_ROOT)/dv/tg/model/kx_tg_model.h
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(TG_TB_CC) $(TG_TB_CCFLAGS) -c $< -o $@

# The baseline of the workload figures is the gshare model of the Kalix-LP
# workload flow, compiled from its own source.
$(TG_TB_BUILD)/model/kx_gshare.o: $(TG_TB_ROOT)/dv/model/kx_gshare.c $(TG_TB_ROOT)/dv/model/kx_gshare.h
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(TG_TB_CC) $(TG_TB_CCFLAGS) -c $< -o $@

$(TG_TB_BUILD)/model/kx_tg_replay.o: $(TG_REPLAY_SRC) $(TG_TB_ROOT)/dv/tg/workload/kx_tg_replay.h
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(TG_TB_CC) $(TG_TB_CCFLAGS) -c $< -o $@

define tg_tb_build_rule
$(call tg_tb_bin,$(1)): $(TG_TB_SRCS) $(TG_TB_RTL) $(TG_TB_OBJS_$(1)) $(TG_TB_COV_DEPS)
	@mkdir -p $(TG_TB_BUILD)/$(1)
	@test -f $(TG_TB_ROOT)/$(TG_CHK_F) || { echo "missing $(TG_CHK_F)"; exit 1; }
	cd $(TG_TB_ROOT) && $(VERILATOR) $(call tg_tb_flags,$(1)) $(TG_TB_CFG_$(1)) $(TG_TB_DEF_$(1)) \
	    -f $(TG_RTL_F) -f $(TG_CHK_F) $(TG_TB_PROPS) dv/tg/tb/kx_tg_tb_pkg.sv dv/tg/tb/tb_top.sv \
	    -LDFLAGS "$(TG_TB_OBJS_$(1))" --Mdir $(TG_TB_BUILD)/$(1)/obj -o kx_tg_tb \
	    > $(TG_TB_BUILD)/$(1)/build.log 2>&1 || \
	    { grep -m 20 '%Error' $(TG_TB_BUILD)/$(1)/build.log; \
	      echo "$(1) build failed, see $(TG_TB_BUILD)/$(1)/build.log"; exit 1; }
endef
$(foreach cfg,$(TG_TB_CONFIGS),$(eval $(call tg_tb_build_rule,$(cfg))))

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# A run passes only with its own PASS line, exit code 0 and no simulator
# error, so a crash, an assertion, the bench watchdog or the time-out fails
# it. A KX_TG_PROTOCOL warning that the test did not announce with an
# EXPECT_PROTOCOL line fails it as well.
TG_TB_CHECK := awk ' \
    /^EXPECT_PROTOCOL / { want[$$2] = 1; next } \
    /%Error/ { if (bad == "") bad = $$0; next } \
    /KX_TG_PROTOCOL / { flag = $$0; sub(/.*KX_TG_PROTOCOL /, "", flag); sub(/[^a-z_].*/, "", flag); \
                        if (!(flag in want) && bad == "") bad = "protocol warning not announced: " flag } \
    END { if (bad != "") print bad }'

# Run name: the test, then _s and the seed when one is given, after the
# build and an underscore unless it is the default build
define tg_tb_run_cmd
	@mkdir -p $(dir $@)
	@cfg=$(word 1,$(subst __, ,$*)); test=$(word 2,$(subst __, ,$*)); seed=$(word 3,$(subst __, ,$*)); \
	 name=$$( [ "$$cfg" = default ] || printf '%s_' $$cfg )$$test$${seed:+_s$$seed}; \
	 bin=$(TG_TB_BUILD)/$$cfg/obj/kx_tg_tb; log=$(basename $@).log; \
	 if [ ! -x $$bin ]; then echo "FAIL $$name $$cfg build failed" > $@; exit 0; fi; \
	 mkdir -p $(basename $@).dir; \
	 ( cd $(basename $@).dir && timeout $(TG_TB_TIMEOUT) $$bin +test=$$test +name=$$name \
	     +seed=$${seed:-1} +verilator+seed+$${seed:-1} +verilator+rand+reset+2 $(1) ) > $$log 2>&1; rc=$$?; \
	 line=$$(grep -E '^(PASS|FAIL) ' $$log | head -1); \
	 simerr=$$($(TG_TB_CHECK) $$log); \
	 if [ $$rc -eq 124 ]; then line="FAIL $$name time-out after $(TG_TB_TIMEOUT) s"; \
	 elif [ -n "$$simerr" ] && [ "$${line#PASS}" != "$$line" ]; then line="FAIL $$name $$simerr"; \
	 elif [ -z "$$line" ]; then line="FAIL $$name exit code $$rc without a verdict"; \
	 elif [ $$rc -ne 0 ] && [ "$${line#PASS}" != "$$line" ]; then line="FAIL $$name exit code $$rc"; fi; \
	 echo "$$line" > $@
endef

$(TG_TB_RUN)/%.result:
	$(call tg_tb_run_cmd,)

$(TG_TB_RUN)/long/%.result:
	$(call tg_tb_run_cmd,+cycles=$(TG_TB_LONG_CYCLES))

tg-tb-results: $(TG_TB_RESULTS)

tg-tb-long-results: $(TG_TB_LONG_RESULTS)

# A listed failure is reported as KNOWN with its reason and does not fail
# the target. A run without a result line is a failure.
define tg_tb_collect
	@for r in $(2); do \
	   if [ -s $$r ]; then cat $$r; \
	   else echo "FAIL $$(basename $$r .result) no result"; fi; \
	 done | awk 'NR == FNR { if ($$1 !~ /^#/ && NF) why[$$1] = $$0; next } \
	             /^FAIL / && ($$2 in why) { print "KNOWN " why[$$2]; next } { print }' \
	     $(TG_TB_KNOWN) - > $(1)
	@cat $(1)
	@pass=$$(grep -c '^PASS ' $(1)); known=$$(grep -c '^KNOWN ' $(1)); fail=$$(grep -c '^FAIL ' $(1)); \
	 echo "$$pass passed, $$fail failed, $$known known"; test $$fail -eq 0
endef

test:
	@rm -rf $(TG_TB_RUN)
	-@$(MAKE) --no-print-directory -f $(TG_TB_MK) -k build
	-@$(MAKE) --no-print-directory -f $(TG_TB_MK) $(TG_TB_PAR) tg-tb-results
	$(call tg_tb_collect,$(TG_TB_BUILD)/results.txt,$(TG_TB_RESULTS))

test-long:
	@rm -rf $(TG_TB_RUN)/long
	-@$(MAKE) --no-print-directory -f $(TG_TB_MK) $(call tg_tb_bin,default)
	-@$(MAKE) --no-print-directory -f $(TG_TB_MK) $(TG_TB_PAR) tg-tb-long-results \
	    TG_TB_TIMEOUT=7200
	$(call tg_tb_collect,$(TG_TB_BUILD)/results_long.txt,$(TG_TB_LONG_RESULTS))
