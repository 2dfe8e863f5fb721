# ============================================================================
# unit.mk : kx_spec unit testbench build and run
# ============================================================================

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# SPEC_COVER=1 adds line coverage in a folder of its own, and every run
# writes its own data file into SPEC_COV_DATA.
SPEC_COVER     ?= 0
SPEC_DIR       := dv/unit/kx_spec
SPEC_BUILD     := build/unit_spec$(if $(filter 1,$(SPEC_COVER)),_cov)
SPEC_COV_DATA  ?= $(SPEC_BUILD)/coverage
SPEC_RTL       ?= $(shell grep -E '^rtl/kx_spec[a-z_]*\.v' rtl/kx.f)
# The checker is compiled in only when it binds itself into kx_spec.
SPEC_CHK       := $(shell grep -lE '^[[:space:]]*bind[[:space:]]+kx_spec[[:space:]]' rtl/chk/kx_spec_chk.sv 2>/dev/null)
SPEC_SRCS      := $(SPEC_RTL) $(SPEC_CHK) $(SPEC_DIR)/tb_kx_spec.sv

SPEC_TESTS     := reset_inputs append_retire orphan both_slots rewind_full rewind_n \
                  merge_older younger_ignored equal_point wrap_merge older_cleared older_kept \
                  younger_far_stop equal_after_retire pending_other correction kill_walk \
                  flush_walk random random_quiet
SPEC_SEEDS     := 1 2 3
SPEC_TIMEOUT   ?= 300
SPEC_MK        := $(abspath $(lastword $(MAKEFILE_LIST)))

# Run slots, one per core up to four, unless a parent make shares its own
UNIT_NPROC     := $(shell nproc 2>/dev/null || echo 1)
UNIT_JOBS      ?= $(if $(filter 1 2 3 4,$(UNIT_NPROC)),$(UNIT_NPROC),4)
UNIT_PAR        = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(UNIT_JOBS))

# Warnings stay non-fatal because the RTL carries no timescale and the bench
# mixes int and bit freely. Low C++ optimisation keeps the build short, since
# the flattened per-entry arrays make very large sources. The small build is
# compiled at -O0, because its runs take a few seconds even so, but the random
# runs of the full build need -O1 to stay within their time-out. At -O1 gcc
# spends most of its time in the alias walks of value numbering on the long
# generated functions, and a limit of 100 queries per access cuts that with no
# change in run time. The test program is compiled as set in program.mk.
SPEC_VFLAGS    ?= --cc --exe --main --timing --assert --x-initial unique --x-assign unique -Irtl \
                  --top-module tb_kx_spec -Wno-fatal -j 2 --output-groups 8 \
                  $(if $(filter 1,$(SPEC_COVER)),--coverage-line)
SPEC_OPT_full  ?= OPT_FAST="-O1 --param=sccvn-max-alias-queries-per-access=100" OPT_SLOW=-O0 OPT_GLOBAL=-O1
SPEC_OPT_small ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
SPEC_PROGRAM   := $(abspath $(SPEC_DIR)/program.mk)
SPEC_SMALL     := -GSETS=2 -GFTQ_DEPTH=3 -GLOG_DEPTH=6 -GLOG_BANKS=2

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# The C++ make takes the job slots of a parent make.
$(SPEC_BUILD)/full/Vtb_kx_spec: $(SPEC_SRCS) $(SPEC_PROGRAM)
	@mkdir -p $(SPEC_BUILD)/full
	verilator $(SPEC_VFLAGS) --Mdir $(SPEC_BUILD)/full $(SPEC_SRCS) > $(SPEC_BUILD)/full/build.log 2>&1 || \
	    { tail -40 $(SPEC_BUILD)/full/build.log; exit 1; }
	$(MAKE) --no-print-directory $(UNIT_PAR) -C $(SPEC_BUILD)/full -f Vtb_kx_spec.mk -f $(SPEC_PROGRAM) $(SPEC_OPT_full) >> $(SPEC_BUILD)/full/build.log 2>&1 || \
	    { tail -40 $(SPEC_BUILD)/full/build.log; exit 1; }

$(SPEC_BUILD)/small/Vtb_kx_spec: $(SPEC_SRCS) $(SPEC_PROGRAM)
	@mkdir -p $(SPEC_BUILD)/small
	verilator $(SPEC_VFLAGS) $(SPEC_SMALL) --Mdir $(SPEC_BUILD)/small $(SPEC_SRCS) > $(SPEC_BUILD)/small/build.log 2>&1 || \
	    { tail -40 $(SPEC_BUILD)/small/build.log; exit 1; }
	$(MAKE) --no-print-directory $(UNIT_PAR) -C $(SPEC_BUILD)/small -f Vtb_kx_spec.mk -f $(SPEC_PROGRAM) $(SPEC_OPT_small) >> $(SPEC_BUILD)/small/build.log 2>&1 || \
	    { tail -40 $(SPEC_BUILD)/small/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Runs, as size__name__seed
# ----------------------------------------------------------------------------
spec_word  = $(word $(2),$(subst __, ,$(1)))
spec_label = $(call spec_word,$(1),2)$(if $(filter small,$(call spec_word,$(1),1)),_small)$(if \
             $(filter random%,$(call spec_word,$(1),2)),.$(call spec_word,$(1),3))

SPEC_RUNS_FULL  := $(foreach name,$(SPEC_TESTS),$(foreach seed,$(if $(filter random%,$(name)),$(SPEC_SEEDS),1),full__$(name)__$(seed)))
SPEC_RUNS_SMALL := $(patsubst full__%,small__%,$(SPEC_RUNS_FULL))
SPEC_RUNS       := $(SPEC_RUNS_FULL) $(SPEC_RUNS_SMALL)

SPEC_RUN        := $(SPEC_BUILD)/run
SPEC_RESULTS    := $(addprefix $(SPEC_RUN)/,$(addsuffix /result,$(SPEC_RUNS)))

# Each run sits in its own folder and counts as failed unless it prints its
# own PASS line and exits with zero, so a crash, an assertion stop or a
# time-out never reads as a pass. The binary is called by its absolute path,
# because the run's own folder is its working directory.
define spec_run
	@rm -rf $(@D) && mkdir -p $(@D)
	@size=$(call spec_word,$*,1); name=$(call spec_word,$*,2); seed=$(call spec_word,$*,3); \
	 label=$(call spec_label,$*); log=$(@D)/test.log; \
	 $(if $(filter 1,$(SPEC_COVER)),mkdir -p $(abspath $(SPEC_COV_DATA)); \
	   cover=+verilator+coverage+file+$(abspath $(SPEC_COV_DATA))/unit_$*.dat;) \
	 ( cd $(@D) && exec timeout -k 10 $(SPEC_TIMEOUT) $(abspath $(SPEC_BUILD))/$$size/Vtb_kx_spec \
	   +test=$$name +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $$cover ) > $$log 2>&1; rc=$$?; \
	 line=$$(grep -E '^(PASS|FAIL) ' $$log | head -1); \
	 if [ $$rc -eq 124 ]; then \
	   line="FAIL $$label time-out after $(SPEC_TIMEOUT) s, see $$log"; \
	 elif [ $$rc -ne 0 ] || [ -z "$$line" ]; then \
	   line="FAIL $$label exit code $$rc, see $$log"; \
	 else \
	   line=$$(echo "$$line" | sed -E "s/^(PASS|FAIL) [^ ]+/\1 $$label/"); \
	 fi; \
	 echo "$$line" > $@
endef

$(addprefix $(SPEC_RUN)/,$(addsuffix /result,$(SPEC_RUNS_FULL))): $(SPEC_RUN)/%/result: $(SPEC_BUILD)/full/Vtb_kx_spec
	$(spec_run)

$(addprefix $(SPEC_RUN)/,$(addsuffix /result,$(SPEC_RUNS_SMALL))): $(SPEC_RUN)/%/result: $(SPEC_BUILD)/small/Vtb_kx_spec
	$(spec_run)

# ----------------------------------------------------------------------------
# Regression
# ----------------------------------------------------------------------------
# Both builds and then the runs share UNIT_JOBS slots, and -k lets the runs
# of one size go ahead when the other fails to build. A run that leaves no
# result is counted as failed. Results and figures are listed in test order.
.PHONY: test unit_spec_test unit_spec_runs
test: unit_spec_test

unit_spec_test:
	@rm -rf $(SPEC_RUN) $(SPEC_BUILD)/results.txt $(SPEC_COV_DATA) && mkdir -p $(SPEC_BUILD)
	-@$(MAKE) --no-print-directory -f $(SPEC_MK) -k $(UNIT_PAR) unit_spec_runs
	@for pair in $(foreach run,$(SPEC_RUNS),$(run):$(call spec_label,$(run))); do \
	  dir=$(SPEC_RUN)/$${pair%%:*}; \
	  grep '^FIGURE ' $$dir/test.log 2>/dev/null; \
	  line=$$(head -1 $$dir/result 2>/dev/null); \
	  case "$$line" in "PASS "*|"FAIL "*) ;; *) line="FAIL $${pair#*:} no result in $$dir";; esac; \
	  echo "$$line" | tee -a $(SPEC_BUILD)/results.txt; \
	done; \
	pass=$$(grep -c '^PASS' $(SPEC_BUILD)/results.txt); \
	fail=$$(grep -c '^FAIL' $(SPEC_BUILD)/results.txt); \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

unit_spec_runs: $(SPEC_RESULTS)
