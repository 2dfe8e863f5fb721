# ==========================================================================
# tb.mk : top-level testbench build and regression
# ==========================================================================

TB_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
TB_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))
TB_JOBS    ?= 2
TB_TIMEOUT ?= 900

# Under a parent make's job slots the runs and the C++ compile take those
# slots, and alone they take TB_JOBS.
TB_PAR      = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(TB_JOBS))

# --------------------------------------------------------------------------
# Build options
# --------------------------------------------------------------------------

# TB_SIZE=small builds the bench and the model at 2 sets, 8 FTQ entries and
# 16-record logs of 8 banks, the size of the layout netlist. TB_PORTS_ONLY=1
# reads no net inside the DUT, so a flattened netlist can stand in for it,
# and TB_DUT_PARAMS=0 then drops the parameter overrides that a netlist does
# not have.
TB_SIZE       ?= full
TB_PORTS_ONLY ?= 0
TB_DUT_PARAMS ?= 1
TB_DUT_SRCS   ?= -f rtl/kx.f -f rtl/kx_chk.f

# TB_CHECKER=0 states that the DUT sources hold no kx_top_chk, as for a
# netlist, so the runs cannot count KX_PROTOCOL warnings against the counts
# that their tests state.
TB_CHECKER    ?= 1

# TB_COVER=1 adds line and user coverage and the cover module, and every run
# writes its own data file into TB_COV_DATA. TB_TOGGLE=1 adds toggle and
# expression coverage of the design files alone.
TB_COVER      ?= 0
TB_TOGGLE     ?= 0

ifeq ($(TB_SIZE),small)
TB_SETS      ?= 2
TB_FTQ_DEPTH ?= 8
TB_LOG_DEPTH ?= 16
TB_LOG_BANKS ?= 8
else
TB_SETS      ?= 64
TB_FTQ_DEPTH ?= 48
TB_LOG_DEPTH ?= 96
TB_LOG_BANKS ?= 8
endif

TB_DEFINES := +define+KX_TB_SETS=$(TB_SETS) +define+KX_TB_FTQ_DEPTH=$(TB_FTQ_DEPTH) \
              +define+KX_TB_LOG_DEPTH=$(TB_LOG_DEPTH) +define+KX_TB_LOG_BANKS=$(TB_LOG_BANKS) \
              $(if $(filter 1,$(TB_PORTS_ONLY)),+define+KX_TB_PORTS_ONLY) \
              $(if $(filter 0,$(TB_DUT_PARAMS)),+define+KX_TB_NO_DUT_PARAMS)

# Each option set builds in its own folder
TB_NAME    ?= tb$(if $(filter small,$(TB_SIZE)),_small)$(if $(filter 1,$(TB_PORTS_ONLY)),_ports)$(if \
              $(filter 1,$(TB_COVER)),_cov)$(if $(filter 1,$(TB_TOGGLE)),_toggle)
TB_BUILD   := $(TB_ROOT)/build/$(TB_NAME)
TB_OBJ     := $(TB_BUILD)/obj
TB_BIN     := $(TB_OBJ)/kx_tb
TB_RUN     := $(TB_BUILD)/run
TB_COV_DATA ?= $(TB_BUILD)/coverage

VERILATOR  ?= verilator
TB_CC      ?= gcc

KX_MODEL_SRCS ?= $(TB_ROOT)/dv/model/kx_model.c \
                 $(TB_ROOT)/dv/model/kx_gshare.c

# --------------------------------------------------------------------------
# Test list, as name__seed, or name__seed__mc to run with +mode_changes
# --------------------------------------------------------------------------

TB_TESTS := random__1 random__2 random__3 random__4 random__5 \
            reset_mid__1 reset_mid__2 \
            rand_init__1 rand_init__2 rand_init__3 \
            rdr_cmt_same_entry__1 both_slots_one_entry__1 same_set_alloc__1 \
            trip_overflow__1 rewind_full__1 equal_point__1 corr_retire__1 \
            gen_collision__1 window_squash__1 late_main__1 log_room__1 \
            slot1_fwd__1 spacing__1 \
            flush_rewind__1 flush_random__1 flush_random__2 flush_random__3 \
            flush_random__4 flush_alloc__1 flush_realloc__1 domain_write__1 \
            tokens__1 regs__1 fairness__1 fairness__2 quota_drop__1 \
            quota_lower__1 quota_lower__2 quota_lower__3 idle_reach4__1 \
            mode_same_cycle__1 random__1__mc random__2__mc random__3__mc \
            redirect_wrap__1 redirect_wrap__2 quota_flush__1 quota_flush__2 \
            reset_first_cycle__1 debug_read__1 debug_read__2 debug_bound__1 \
            mut_orphan__1 mut_lane_pairs__1 mut_conf_limit__1 mut_lane1_full__1
TB_TESTS += orphan__1 log_full_t1__1
TB_TESTS += commit_early__1 rdr_undelivered__1 cmt_wrong_set__1 inflight_limit__1 rdr_far_point__1
TB_TESTS += rdr_committed__1
TB_TESTS += alloc_beside_overflow__1 alloc_beside_invert__1
TB_TESTS += rsp_slot0_taken_slot1_hit__1 rsp_both_one_entry_taken__1 dir_exit_taken_loop__1 dir_exit_taken_loop__2 \
            dir_loop_once__1 dir_change_rewind__1 dir_two_lanes_one_entry__1 dir_alternating__1 \
            dir_change_next_request__1 dir_both_slots_inverted__1 dir_change_flush__1
TB_TESTS += toggle_domains__1 toggle_limits__1 toggle_owner__1 toggle_overflow_pair__1 toggle_age__1
TB_TESTS += orphan_traffic__2 orphan_traffic__3 orphan_traffic__6 orphan_rewind_end__1
TB_TESTS += orphan_far_head__1 orphan_far_second__1 orphan_traffic_free__1 orphan_traffic_free__4 \
            orphan_traffic_free__6 orphan_traffic_free__7 orphan_traffic_free__8 orphan_traffic_free__9 \
            orphan_traffic_free__10
TB_TESTS += count_other_dir__1 count_wrong_set__1
TB_TESTS += orphan_far_chain__1 orphan_far_chain__2 orphan_far_chain__3

# --------------------------------------------------------------------------
# Tests left out of the option runs, by name, with their reasons
# --------------------------------------------------------------------------

# Scripts that keep more blocks of one thread in flight than the 8 FTQ
# entries of the reduced size (20 to 48 blocks, or 94 records), so kx_top_chk
# flags in_flight in tokens and debug_bound, whose blocks log few records
TB_SKIP_SMALL_FTQ  := equal_point corr_retire gen_collision redirect_wrap flush_rewind dir_change_rewind \
                      flush_alloc flush_realloc debug_read tokens debug_bound

# Scripts that place loops in sets drawn from 64, or draw distinct sets
# until they have four, which 2 sets never give
TB_SKIP_SMALL_SETS := quota_drop quota_lower idle_reach4 quota_flush mode_same_cycle

# Checks that read the observation nets, which the ports-only build does not
# have: quota per set at every step, the entries of the idle thread, the
# design's allocation attempts per token, the end of a rewind on obs_busy,
# and the commit results and entry counts that each far-head, far-second
# and far-chain round reports
TB_SKIP_PORTS := quota_drop quota_lower idle_reach4 quota_flush mode_same_cycle tokens orphan_traffic \
                 orphan_rewind_end orphan_far_head orphan_far_second orphan_traffic_free orphan_far_chain

TB_SKIP_SMALL := $(TB_SKIP_SMALL_FTQ) $(TB_SKIP_SMALL_SETS)

tb_keep = $(foreach run,$(TB_TESTS),$(if $(filter $(word 1,$(subst __, ,$(run))),$(1)),,$(run)))

TB_RESULTS := $(addprefix $(TB_RUN)/,$(addsuffix .result,$(TB_TESTS)))

# --------------------------------------------------------------------------
# Build
# --------------------------------------------------------------------------

# -Wno-fatal keeps width and style warnings of RTL under development from
# stopping the simulation build, because those are enforced by the lint target.
# The C++ is compiled by a make of this file's own, which takes job slots. At
# -O1 the runs are as fast as at -Os and the compile is a quarter shorter,
# and at -O0 the runs are eight times slower. At -O1 gcc spends most of its
# time on the largest files in the alias walks of value numbering, and a limit
# of 100 queries per access cuts the compile by a fifth with no change in run
# time.
TB_COVER_SRCS := $(TB_ROOT)/dv/cover/kx_shadow.sv $(TB_ROOT)/dv/cover/kx_cover.sv
TB_TOGGLE_SRCS := $(TB_ROOT)/dv/cover/kx_cov_toggle.vlt $(TB_ROOT)/dv/cover/kx_cov_start.sv \
                  $(TB_ROOT)/dv/cover/kx_cov_zero.cpp

TB_VFLAGS := --cc --exe --main --timing --assert -j 2 -Wno-fatal \
             --x-initial unique --x-assign unique --output-groups 12 \
             -Irtl -Idv/tb --top-module tb_top $(TB_DEFINES) \
             $(if $(filter 1,$(TB_COVER)),--coverage-line --coverage-user $(TB_COVER_SRCS)) \
             $(if $(filter 1,$(TB_TOGGLE)),--coverage-toggle --coverage-expr --coverage-max-width 8192 $(TB_TOGGLE_SRCS))
TB_OPT    ?= OPT_FAST="-O1 --param=sccvn-max-alias-queries-per-access=100" OPT_SLOW=-O0 OPT_GLOBAL=-O1

TB_SRCS := $(TB_ROOT)/dv/tb/kx_tb_pkg.sv $(TB_ROOT)/dv/tb/kx_bench.svh \
           $(TB_ROOT)/dv/tb/kx_tests.svh $(TB_ROOT)/dv/tb/kx_tests_iso.svh \
           $(TB_ROOT)/dv/tb/kx_tests_work.svh $(TB_ROOT)/dv/tb/kx_tests_mut.svh \
           $(TB_ROOT)/dv/tb/kx_tests_err.svh $(TB_ROOT)/dv/tb/kx_tests_dir.svh \
           $(TB_ROOT)/dv/tb/kx_tests_toggle.svh $(TB_ROOT)/dv/tb/kx_tests_orphan.svh \
           $(TB_ROOT)/dv/tb/kx_tests_chain.svh $(TB_ROOT)/dv/tb/kx_tests_count.svh \
           $(TB_ROOT)/dv/tb/tb_top.sv
TB_RTL  := $(wildcard $(TB_ROOT)/rtl/*.v $(TB_ROOT)/rtl/*.vh $(TB_ROOT)/rtl/chk/*.sv) \
           $(TB_ROOT)/rtl/kx.f $(TB_ROOT)/rtl/kx_chk.f

TB_MODEL_OBJS := $(patsubst %.c,$(TB_BUILD)/model/%.o,$(notdir $(KX_MODEL_SRCS)))
TB_MODEL_LIB  := $(TB_BUILD)/model/libkxmodel.a

.PHONY: test test-small test-ports test-small-ports tb-build tb-results tb-collect tb-list

test:
	@rm -rf $(TB_RUN) $(TB_COV_DATA)
	@$(MAKE) --no-print-directory -f $(TB_MK) tb-build
	-@$(MAKE) --no-print-directory -f $(TB_MK) $(TB_PAR) tb-results
	@$(MAKE) --no-print-directory -f $(TB_MK) tb-collect > $(TB_BUILD)/results.txt
	@cat $(TB_RUN)/*.log | grep '^FIGURE ' > $(TB_BUILD)/figures.txt || true
	@cat $(TB_BUILD)/figures.txt $(TB_BUILD)/results.txt
	@pass=$$(grep -c '^PASS ' $(TB_BUILD)/results.txt); \
	 fail=$$(grep -c '^FAIL ' $(TB_BUILD)/results.txt); \
	 echo "$$pass passed, $$fail failed"; \
	 test $$fail -eq 0

test-small:
	@$(MAKE) --no-print-directory -f $(TB_MK) test TB_SIZE=small TB_TESTS="$(call tb_keep,$(TB_SKIP_SMALL))"

test-ports:
	@$(MAKE) --no-print-directory -f $(TB_MK) test TB_PORTS_ONLY=1 TB_TESTS="$(call tb_keep,$(TB_SKIP_PORTS))"

test-small-ports:
	@$(MAKE) --no-print-directory -f $(TB_MK) test TB_SIZE=small TB_PORTS_ONLY=1 \
	    TB_TESTS="$(call tb_keep,$(TB_SKIP_SMALL) $(TB_SKIP_PORTS))"

tb-build: $(TB_BIN)

tb-list:
	@echo $(TB_TESTS)

# The longest runs start first, so that none of them is left to run alone at
# the end. Results are still listed in test order.
TB_FIRST := alloc_beside_overflow__1 fairness__1 fairness__2

tb-results: $(addprefix $(TB_RUN)/,$(addsuffix .result,$(filter $(TB_FIRST),$(TB_TESTS)))) $(TB_RESULTS)

# A listed run without a result, after a failed build for example, is a failure.
tb-collect:
	@for run in $(TB_TESTS); do \
	   if [ -s $(TB_RUN)/$$run.result ]; then cat $(TB_RUN)/$$run.result; \
	   else echo "FAIL $$run no result"; fi; \
	 done

$(TB_BUILD)/model/%.o: $(TB_ROOT)/dv/model/%.c $(wildcard $(TB_ROOT)/dv/model/*.h)
	@mkdir -p $(dir $@)
	$(TB_CC) -std=c99 -O2 -Wall -I$(TB_ROOT)/dv/model -c $< -o $@

$(TB_MODEL_LIB): $(TB_MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(TB_BIN): $(TB_SRCS) $(TB_RTL) $(TB_MODEL_LIB) $(if $(filter 1,$(TB_COVER)),$(TB_COVER_SRCS)) \
          $(if $(filter 1,$(TB_TOGGLE)),$(TB_TOGGLE_SRCS))
	@mkdir -p $(TB_BUILD)
	cd $(TB_ROOT) && $(VERILATOR) $(TB_VFLAGS) $(TB_DUT_SRCS) \
	    dv/tb/kx_tb_pkg.sv dv/tb/tb_top.sv -LDFLAGS $(TB_MODEL_LIB) \
	    --Mdir $(TB_OBJ) -o kx_tb > $(TB_BUILD)/build.log 2>&1 || \
	    { grep -m 20 '%Error' $(TB_BUILD)/build.log; echo "testbench build failed, see $(TB_BUILD)/build.log"; exit 1; }
	$(MAKE) --no-print-directory $(TB_PAR) -C $(TB_OBJ) -f Vtb_top.mk $(TB_OPT) >> $(TB_BUILD)/build.log 2>&1 || \
	    { grep -m 20 '%Error' $(TB_BUILD)/build.log; echo "testbench build failed, see $(TB_BUILD)/build.log"; exit 1; }

# --------------------------------------------------------------------------
# Runs
# --------------------------------------------------------------------------

# A run counts as passed only with its own PASS line, a zero exit code and no
# simulator error, so a crash, an assertion stop or a time-out is a failure.
# The KX_PROTOCOL warnings of kx_top_chk are counted per flag, and each count
# must equal the sum of the counts on the run's EXPECT_PROTOCOL lines of that
# flag, which is 0 for a flag that the run never names. An unknown flag name,
# a malformed EXPECT_PROTOCOL line and a KX_PROTOCOL line of another format
# fail the run as well. Without kx_top_chk in the DUT no count is compared.
TB_FLAGS  := orphan early_commit in_flight redirect_undelivered record_set flush_kind redirect_far \
             redirect_committed apb_unmapped
TB_SIMERR := awk -v flags="$(TB_FLAGS)" -v counted="$(TB_CHECKER)" ' \
                  BEGIN { n = split(flags, f, " "); for (i = 1; i <= n; i++) { known[f[i]] = 1; want[f[i]] = 0; seen[f[i]] = 0 } } \
                  /^[A-Z]+_PROTOCOL / { \
                    if ($$1 != "EXPECT_PROTOCOL" || NF != 3 || !($$2 in known) || $$3 !~ /^[0-9]+$$/) { \
                      if (bad == "") bad = "malformed protocol announcement: " $$0; next } \
                    want[$$2] += $$3; next } \
                  /^(\[[0-9]+\] )?%Error/ { if (bad == "") bad = $$0; next } \
                  /KX_PROTOCOL/ { \
                    if (!match($$0, /^(\[[0-9]+\] )?%Warning: [^ ]+: [^ ]+: KX_PROTOCOL [a-z_]+:/)) { \
                      if (bad == "") bad = "unparsed protocol line: " $$0; next } \
                    flag = substr($$0, RSTART, RLENGTH); sub(/.* KX_PROTOCOL /, "", flag); sub(/:$$/, "", flag); \
                    if (!(flag in known)) { if (bad == "") bad = "unknown protocol flag: " $$0; next } \
                    seen[flag]++ } \
                  END { if (bad != "") { print bad; exit } \
                        if (counted != "1") exit; \
                        for (k in known) if (seen[k] != want[k]) { \
                          print "protocol flag " k " raised " seen[k] " times, " want[k] " stated"; exit } }'

$(TB_RUN)/%.result: $(TB_BIN)
	@mkdir -p $(TB_RUN)
	@name=$(word 1,$(subst __, ,$*)); seed=$(word 2,$(subst __, ,$*)); \
	 extra=$(if $(filter mc,$(word 3,$(subst __, ,$*))),+mode_changes); \
	 label=$${name}$(if $(filter mc,$(word 3,$(subst __, ,$*))),_mc); \
	 log=$(TB_RUN)/$*.log; \
	 $(if $(filter 1,$(TB_COVER) $(TB_TOGGLE)),mkdir -p $(TB_COV_DATA); extra="$$extra +verilator+coverage+file+$(TB_COV_DATA)/tb_$*.dat";) \
	 timeout $(TB_TIMEOUT) $(TB_BIN) +test=$$name +seed=$$seed $$extra +verilator+seed+$$seed \
	     +verilator+rand+reset+2 +verilator+error+limit+100 > $$log 2>&1; rc=$$?; \
	 line=$$(grep -E '^(PASS|FAIL) ' $$log | head -1); \
	 simerr=$$($(TB_SIMERR) $$log); \
	 if [ $$rc -eq 124 ]; then line="FAIL $${label}_s$${seed} time-out after $(TB_TIMEOUT) s"; \
	 elif [ -n "$$simerr" ]; then line="FAIL $${label}_s$${seed} simulator error: $$simerr"; \
	 elif [ $$rc -ne 0 ] || [ -z "$$line" ]; then line="FAIL $${label}_s$${seed} exit code $$rc without a verdict"; fi; \
	 echo "$$line" > $@
