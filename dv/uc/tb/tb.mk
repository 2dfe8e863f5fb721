# ==========================================================================
# tb.mk : Kalix-UC top-level testbench build and regression
# ==========================================================================

UC_TB_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
UC_TB_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))
UC_TB_JOBS    ?= 2
UC_TB_TIMEOUT ?= 900

# Under a parent make's job slots the runs and the C++ compile take those
# slots, and alone they take UC_TB_JOBS.
UC_TB_PAR      = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(UC_TB_JOBS))

# UC_TB_COVER=1 adds line and user coverage and the cover module in a folder
# of its own, and every run writes its own data file into UC_TB_COV_DATA.
# UC_TB_TOGGLE=1 adds toggle and expression coverage of the design files
# alone, also in a folder of its own.
UC_TB_COVER   ?= 0
UC_TB_TOGGLE  ?= 0

# UC_TB_SIZE=small builds the bench, the model and the design at 2 sets, the
# size of the formal proofs, in a folder of its own.
UC_TB_SIZE    ?= full

# UC_TB_SIZE=alt builds 8 sets, a fill buffer of 12 lines and 6 headers and
# a response queue of 6 entries, for the random tests. UC_TB_SIZE=layout
# builds the size of the unit layouts.
ifeq ($(UC_TB_SIZE),small)
UC_TB_BUILD   := $(UC_TB_ROOT)/build/uc_tb/small
UC_TB_DEFINES := +define+KX_UC_TB_SETS=2
else ifeq ($(UC_TB_SIZE),layout)
include $(UC_TB_ROOT)/syn/uc/kx_uc_layout.mk
UC_TB_BUILD   := $(UC_TB_ROOT)/build/uc_tb/layout
UC_TB_DEFINES := +define+KX_UC_TB_SETS=$(KX_UC_LAYOUT_SETS) +define+KX_UC_TB_FILL_LINES=$(KX_UC_LAYOUT_FILL_LINES) \
                 +define+KX_UC_TB_FILL_RUNS=$(KX_UC_LAYOUT_FILL_RUNS) +define+KX_UC_TB_RSP_DEPTH=$(KX_UC_LAYOUT_RSP_DEPTH)
else ifeq ($(UC_TB_SIZE),alt)
UC_TB_BUILD   := $(UC_TB_ROOT)/build/uc_tb/alt
UC_TB_DEFINES := +define+KX_UC_TB_SETS=8 +define+KX_UC_TB_FILL_LINES=12 +define+KX_UC_TB_FILL_RUNS=6 \
                 +define+KX_UC_TB_RSP_DEPTH=6
else
UC_TB_BUILD   := $(UC_TB_ROOT)/build/uc_tb
UC_TB_DEFINES :=
endif
ifeq ($(UC_TB_COVER),1)
UC_TB_BUILD   := $(UC_TB_BUILD)_cov
endif

# UC_TB_MACRO=1 puts the RAM wrapper on the behavioural macro models of
# dv/uc/macro, in a folder of its own: two fakeram7_256x256 at 32 sets and
# two fakeram7_64x256 at 8 sets (UC_TB_SIZE=alt). The 2-set size has no
# macro. Its runs carry the macro in their names, so that their lines can
# stand in the results of the full-size runs.
UC_TB_MACRO   ?= 0
UC_TB_SUFFIX  :=
ifeq ($(UC_TB_MACRO),1)
ifeq ($(UC_TB_SIZE),small)
$(error UC_TB_MACRO=1 needs UC_TB_SIZE=full or alt, because no macro has 16 words)
endif
UC_TB_BUILD   := $(UC_TB_BUILD)_macro
UC_TB_DEFINES += +define+KX_UC_RAM_MACRO
UC_TB_SUFFIX  := $(if $(filter alt,$(UC_TB_SIZE)),_macro64,_macro256)
endif

ifeq ($(UC_TB_TOGGLE),1)
UC_TB_BUILD   := $(UC_TB_BUILD)_toggle
endif
UC_TB_OBJ     := $(UC_TB_BUILD)/obj
UC_TB_BIN     := $(UC_TB_OBJ)/kx_uc_tb
UC_TB_RUN     := $(UC_TB_BUILD)/run
UC_TB_COV_DATA ?= $(UC_TB_BUILD)/coverage

VERILATOR     ?= verilator
UC_TB_CC      ?= gcc

UC_TB_DUT_SRCS ?= -f rtl/uc/kx_uc.f -f rtl/uc/kx_uc_chk.f
UC_TB_MACRO_SRCS := $(if $(filter 1,$(UC_TB_MACRO)),$(wildcard $(UC_TB_ROOT)/dv/uc/macro/*.v))
UC_TB_DUT_SRCS   += $(UC_TB_MACRO_SRCS)

# A failing run named here, as test_s<seed>, is reported as KNOWN with its
# reason and does not fail the target.
UC_TB_KNOWN   := $(UC_TB_ROOT)/dv/uc/known_failures.txt

# --------------------------------------------------------------------------
# Test list, as name__seed
# --------------------------------------------------------------------------

UC_TB_TESTS_FULL := smoke__1 regs__1 \
               inv_multiline_hit__1 inv_during_install__1 inv_commit_cycle__1 \
               replace_held__1 both_threads_set__1 mode_change_install__1 \
               rsp_full_3line__1 redirect_stages__1 run_18_19__1 drop_causes__1 \
               fill_wait_bound__1 enable_off__1 kill_same_cycle__1 redirect_release__1 \
               flush_install__1 commit_request__1 epoch_wrap__1 evict_after_hit__1 \
               space_release__1 inv_sixteen__1 \
               find1_end_offset__1 find2_stale_ticket__1 find3_cross_line__1 \
               find4_halves__1 find5_timing__1 \
               err_exit__1 err_count__1 err_decrease__1 err_first_offset__1 \
               err_end_offset__1 err_orphan__1 \
               reset_traffic__1 reset_traffic__2 \
               reset_outputs__1 reset_outputs__2 reset_outputs__3 reset_ignore__1 reset_ignore__2 \
               random__1 random__2 random__3 random__4 random__5 random__6 random__7 random__8 \
               random_bp__1 random_bp__2 random_bp__3 random_mode__1 random_mode__2 random_mode__3 \
               random_small_set__1 random_small_set__2 random_small_set__3 \
               random_err__1 random_err__2 random_storm__1 random_storm__2 \
               mode_back_to_back__1 mode_back_to_back__2 \
               partition__1 partition__2 partition_t1__1 \
               plru_three_line__1 evict_hot_run__1 epoch_wrap_queued__1 mut_drop_first__1 \
               install_rate__1
UC_TB_TESTS_FULL += toggle_fill_full__1

# At 2 sets the directed tests fold their set numbers into the two sets, so
# more of their windows share a set than at full size.
UC_TB_TESTS_SMALL := $(UC_TB_TESTS_FULL)

# The directed tests count on the default fill buffer and queue sizes
UC_TB_TESTS_ALT := reset_traffic__1 reset_outputs__1 reset_ignore__1 random__1 random__2 \
                   random_bp__1 random_mode__1 random_small_set__1 random_err__1 random_storm__1 \
                   partition__1 partition_t1__1

# The macro builds run the lists of their sizes. Beside the flop build,
# test runs a named subset on the 32-set macro build (UC_TB_MACRO_LIST=short):
# every directed test, every reset test and seed 1 of four random tests. The
# other random seeds and the partition check repeat traffic whose install,
# hit, kill and reset cases the subset already holds, and test-macro runs the
# whole list on that build.
UC_TB_TESTS_MACRO_SHORT := $(filter-out random__2 random__3 random__4 random__5 random__6 random__7 \
                             random__8 random_bp__2 random_bp__3 random_mode__1 random_mode__2 random_mode__3 \
                             random_small_set__2 random_small_set__3 random_err__1 random_err__2 \
                             random_storm__2 partition__1 partition__2 partition_t1__1,$(UC_TB_TESTS_FULL))
UC_TB_MACRO_LIST ?= full
UC_TB_TESTS_MACRO256 := $(if $(filter short,$(UC_TB_MACRO_LIST)),$(UC_TB_TESTS_MACRO_SHORT),$(UC_TB_TESTS_FULL))
UC_TB_TESTS_MACRO64  := $(UC_TB_TESTS_ALT)

ifeq ($(UC_TB_MACRO)$(UC_TB_SIZE),1full)
UC_TB_TESTS := $(UC_TB_TESTS_MACRO256)
else ifeq ($(UC_TB_MACRO)$(UC_TB_SIZE),1alt)
UC_TB_TESTS := $(UC_TB_TESTS_MACRO64)
else ifeq ($(UC_TB_SIZE),small)
UC_TB_TESTS := $(UC_TB_TESTS_SMALL)
else ifeq ($(UC_TB_SIZE),layout)
UC_TB_TESTS := $(UC_TB_TESTS_FULL)
else ifeq ($(UC_TB_SIZE),alt)
UC_TB_TESTS := $(UC_TB_TESTS_ALT)
else
UC_TB_TESTS := $(UC_TB_TESTS_FULL)
endif

UC_TB_RESULTS := $(addprefix $(UC_TB_RUN)/,$(addsuffix .result,$(UC_TB_TESTS)))

# --------------------------------------------------------------------------
# Build
# --------------------------------------------------------------------------

# -Wno-fatal keeps width and style warnings of RTL under development from
# stopping the simulation build, because those are enforced by the lint target.
# The C++ is compiled by a make of this file's own, which takes job slots.
UC_TB_COVER_SRCS := $(UC_TB_ROOT)/dv/uc/cover/kx_uc_cover.sv $(UC_TB_ROOT)/dv/uc/tb/kx_uc_tb_cov.vlt
UC_TB_TOGGLE_SRCS := $(UC_TB_ROOT)/dv/uc/cover/kx_uc_cov_toggle.vlt $(UC_TB_ROOT)/dv/uc/cover/kx_uc_cov_start.sv \
                     $(UC_TB_ROOT)/dv/uc/cover/kx_uc_cov_zero.cpp

# Short functions in one C++ file of each kind (fast and slow) compile in
# about two thirds of the CPU time of many small files, because every file
# loads the precompiled header and the long scheduling functions compile slowly.
UC_TB_SPLIT  ?= --output-split-cfuncs 2000 --output-groups 1
UC_TB_VFLAGS := --cc --exe --main --timing --assert -j 2 -Wno-fatal \
                --x-initial unique --x-assign unique $(UC_TB_SPLIT) \
                -Irtl/uc -Idv/uc/tb --top-module tb_top $(UC_TB_DEFINES) \
                $(if $(filter 1,$(UC_TB_COVER)),--coverage-line --coverage-user $(UC_TB_COVER_SRCS)) \
                $(if $(filter 1,$(UC_TB_TOGGLE)),--coverage-toggle --coverage-expr --coverage-max-width 8192 $(UC_TB_TOGGLE_SRCS))
UC_TB_OPT    ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

UC_TB_SRCS := $(wildcard $(UC_TB_ROOT)/dv/uc/tb/*.sv $(UC_TB_ROOT)/dv/uc/tb/*.svh)
UC_TB_RTL  := $(wildcard $(UC_TB_ROOT)/rtl/uc/*.v $(UC_TB_ROOT)/rtl/uc/*.vh $(UC_TB_ROOT)/rtl/uc/chk/*.sv) \
              $(wildcard $(UC_TB_ROOT)/rtl/uc/*.f) $(UC_TB_MACRO_SRCS)

UC_TB_MODEL_OBJ := $(UC_TB_BUILD)/model/kx_uc_model.o

# The full-size test also builds and runs the macro build, beside its own
# build, and its results take the macro runs' lines. UC_TB_MACRO_RUNS=0
# leaves it out.
UC_TB_MACRO_RUNS ?= 1
UC_TB_MACRO_GOAL := $(if $(filter 1full0,$(UC_TB_MACRO_RUNS)$(UC_TB_SIZE)$(UC_TB_MACRO)),uc-tb-macro)
UC_TB_MACRO_ARGS := UC_TB_MACRO=1 UC_TB_COVER=0 UC_TB_SIZE=full UC_TB_MACRO_LIST=short

.PHONY: test test-small test-alt test-layout test-macro test-macro64 uc-tb-build uc-tb-results \
        uc-tb-collect uc-tb-list uc-tb-macro uc-tb-rerun

# The model self-test leaves one line of its own in the results.
# UC_TB_MODEL_TEST=0 reads the results of a self-test that the caller ran
# before, so that test-uc runs it once.
UC_TB_MODEL_TEST ?= 1

test:
	@rm -rf $(UC_TB_RUN) $(UC_TB_COV_DATA)
	@mkdir -p $(UC_TB_BUILD)
	$(if $(filter 1,$(UC_TB_MODEL_TEST)),-@$(MAKE) --no-print-directory -f $(UC_TB_ROOT)/dv/uc/model/model.mk test > $(UC_TB_BUILD)/model.log 2>&1)
	-@$(MAKE) --no-print-directory -f $(UC_TB_MK) $(UC_TB_PAR) uc-tb-build $(UC_TB_MACRO_GOAL) UC_TB_SIZE=$(UC_TB_SIZE)
	-@$(MAKE) --no-print-directory -f $(UC_TB_MK) $(UC_TB_PAR) uc-tb-results UC_TB_SIZE=$(UC_TB_SIZE)
	@if [ -s $(UC_TB_ROOT)/build/uc_model/results.txt ] && ! grep -q '^FAIL ' $(UC_TB_ROOT)/build/uc_model/results.txt; \
	 then echo "PASS uc_model_selftest ($$(grep -c '^PASS ' $(UC_TB_ROOT)/build/uc_model/results.txt) cases)"; \
	 else echo "FAIL uc_model_selftest see $(UC_TB_BUILD)/model.log"; fi > $(UC_TB_BUILD)/results.txt
	@{ $(uc_tb_collect); \
	   $(if $(UC_TB_MACRO_GOAL),$(MAKE) -s --no-print-directory -f $(UC_TB_MK) uc-tb-collect $(UC_TB_MACRO_ARGS);) } | \
	 awk 'NR == FNR { if ($$1 !~ /^#/ && NF) { name[$$1] = 1; why[$$1] = $$0 }; next } \
	      /^FAIL / && ($$2 in name) { print "KNOWN " why[$$2]; next } { print }' \
	     $(UC_TB_KNOWN) - >> $(UC_TB_BUILD)/results.txt
	@cat $(UC_TB_RUN)/*.log 2>/dev/null | grep '^FIGURE ' > $(UC_TB_BUILD)/figures.txt || true
	@cat $(UC_TB_BUILD)/figures.txt $(UC_TB_BUILD)/results.txt
	@pass=$$(grep -c '^PASS ' $(UC_TB_BUILD)/results.txt); \
	 known=$$(grep -c '^KNOWN ' $(UC_TB_BUILD)/results.txt); \
	 fail=$$(grep -c '^FAIL ' $(UC_TB_BUILD)/results.txt); \
	 echo "$$pass passed, $$known known, $$fail failed"; \
	 test $$fail -eq 0

test-small:
	@$(MAKE) --no-print-directory -f $(UC_TB_MK) test UC_TB_SIZE=small

test-alt:
	@$(MAKE) --no-print-directory -f $(UC_TB_MK) test UC_TB_SIZE=alt

test-layout:
	@$(MAKE) --no-print-directory -f $(UC_TB_MK) test UC_TB_SIZE=layout

test-macro:
	@$(MAKE) --no-print-directory -f $(UC_TB_MK) test UC_TB_MACRO=1 UC_TB_SIZE=full

test-macro64:
	@$(MAKE) --no-print-directory -f $(UC_TB_MK) test UC_TB_MACRO=1 UC_TB_SIZE=alt

uc-tb-macro:
	-@$(MAKE) --no-print-directory -f $(UC_TB_MK) uc-tb-rerun $(UC_TB_MACRO_ARGS)

uc-tb-rerun:
	@rm -rf $(UC_TB_RUN)
	-@$(MAKE) --no-print-directory -f $(UC_TB_MK) uc-tb-results

uc-tb-list:
	@for run in $(UC_TB_TESTS); do echo $$run; done

uc-tb-build: $(UC_TB_BIN)

uc-tb-results: $(UC_TB_RESULTS)

# A listed run without a result, after a failed build for example, is a failure.
uc_tb_collect = for run in $(UC_TB_TESTS); do \
	   if [ -s $(UC_TB_RUN)/$$run.result ]; then cat $(UC_TB_RUN)/$$run.result; \
	   else echo "FAIL $$(echo $$run | sed 's/__\([0-9]*\)$$/_s\1/')$(UC_TB_SUFFIX) no result"; fi; \
	 done

uc-tb-collect:
	@$(uc_tb_collect)

$(UC_TB_MODEL_OBJ): $(UC_TB_ROOT)/dv/uc/model/kx_uc_model.c $(UC_TB_ROOT)/dv/uc/model/kx_uc_model.h
	@mkdir -p $(dir $@)
	$(UC_TB_CC) -std=c99 -O2 -Wall -fPIC -I$(UC_TB_ROOT)/dv/uc/model -c $< -o $@

$(UC_TB_BIN): $(UC_TB_SRCS) $(UC_TB_RTL) $(UC_TB_MODEL_OBJ) $(if $(filter 1,$(UC_TB_COVER)),$(UC_TB_COVER_SRCS)) \
             $(if $(filter 1,$(UC_TB_TOGGLE)),$(UC_TB_TOGGLE_SRCS))
	@mkdir -p $(UC_TB_BUILD)
	cd $(UC_TB_ROOT) && $(VERILATOR) $(UC_TB_VFLAGS) $(UC_TB_DUT_SRCS) \
	    dv/uc/tb/kx_uc_tb_pkg.sv dv/uc/tb/tb_top.sv -LDFLAGS $(UC_TB_MODEL_OBJ) \
	    --Mdir $(UC_TB_OBJ) -o kx_uc_tb > $(UC_TB_BUILD)/build.log 2>&1 || \
	    { grep -m 20 '%Error' $(UC_TB_BUILD)/build.log; echo "testbench build failed, see $(UC_TB_BUILD)/build.log"; exit 1; }
	$(MAKE) --no-print-directory $(UC_TB_PAR) -C $(UC_TB_OBJ) -f Vtb_top.mk $(UC_TB_OPT) >> $(UC_TB_BUILD)/build.log 2>&1 || \
	    { grep -m 20 '%Error' $(UC_TB_BUILD)/build.log; echo "testbench build failed, see $(UC_TB_BUILD)/build.log"; exit 1; }

# --------------------------------------------------------------------------
# Runs
# --------------------------------------------------------------------------

# A run counts as passed only with its own PASS line, a zero exit code and no
# simulator error, so a crash, an assertion stop or a time-out is a failure.
# A KX_UC_PROTOCOL warning fails the run unless the test printed
# EXPECT_PROTOCOL with its flag before it, and an announced flag that was
# never raised fails the run as well. An unknown flag and a KX_UC_PROTOCOL
# line of another format fail the run.
UC_TB_FLAGS  := exit_before_entry fill_count offset_decrease first_offset end_offset orphan_beat
UC_TB_SIMERR := awk -v flags="$(UC_TB_FLAGS)" ' \
                  BEGIN { n = split(flags, f, " "); for (i = 1; i <= n; i++) known[f[i]] = 1 } \
                  /^EXPECT_PROTOCOL / { \
                    if (NF != 2 || !($$2 in known)) { if (bad == "") bad = "unknown protocol flag in: " $$0; next } \
                    want[$$2] = 1; next } \
                  /^(\[[0-9]+\] )?%Error/ { if (bad == "") bad = $$0; next } \
                  /KX_UC_PROTOCOL/ { \
                    if (!match($$0, /^(\[[0-9]+\] )?%Warning: [^ ]+: [^ ]+: KX_UC_PROTOCOL [a-z_0-9]+:/)) { \
                      if (bad == "") bad = "unparsed protocol line: " $$0; next } \
                    flag = substr($$0, RSTART, RLENGTH); sub(/.* KX_UC_PROTOCOL /, "", flag); sub(/:$$/, "", flag); \
                    seen[flag] = 1; \
                    if (!(flag in want) && bad == "") bad = "protocol error not announced: " $$0 } \
                  END { if (bad != "") { print bad; exit } \
                        for (k in want) if (!(k in seen)) { print "announced protocol flag " k " not raised"; exit } }'

$(UC_TB_RUN)/%.result: $(UC_TB_BIN)
	@mkdir -p $(UC_TB_RUN)
	@name=$(word 1,$(subst __, ,$*)); seed=$(word 2,$(subst __, ,$*)); \
	 log=$(UC_TB_RUN)/$*.log; \
	 $(if $(filter 1,$(UC_TB_COVER) $(UC_TB_TOGGLE)),mkdir -p $(UC_TB_COV_DATA); cover=+verilator+coverage+file+$(UC_TB_COV_DATA)/tb_$*.dat;) \
	 timeout $(UC_TB_TIMEOUT) $(UC_TB_BIN) +test=$$name +seed=$$seed +verilator+seed+$$seed \
	     +verilator+rand+reset+2 +verilator+error+limit+100 $$cover $(if $(UC_TB_SUFFIX),+suffix=$(UC_TB_SUFFIX)) \
	     > $$log 2>&1; rc=$$?; \
	 line=$$(grep -E '^(PASS|FAIL) ' $$log | head -1); \
	 simerr=$$($(UC_TB_SIMERR) $$log); \
	 run=$${name}_s$${seed}$(UC_TB_SUFFIX); \
	 if [ $$rc -eq 124 ]; then line="FAIL $$run time-out after $(UC_TB_TIMEOUT) s"; \
	 elif [ -n "$$simerr" ]; then line="FAIL $$run simulator error: $$simerr"; \
	 elif [ $$rc -ne 0 ] || [ -z "$$line" ]; then line="FAIL $$run exit code $$rc without a verdict"; fi; \
	 echo "$$line" > $@
