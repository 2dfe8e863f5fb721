# ============================================================================
# unit.mk : Fill and install unit testbench build and run
# ============================================================================

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
INSTALL_DIR     := dv/uc/unit/install
INSTALL_BUILD   ?= build/uc_install
INSTALL_RTL     := rtl/uc/kx_uc_fill.v rtl/uc/kx_uc_install_victim.v rtl/uc/kx_uc_install.v
INSTALL_CHK     := rtl/uc/chk/kx_uc_fill_chk.sv rtl/uc/chk/kx_uc_install_chk.sv
INSTALL_SRCS    := $(INSTALL_RTL) $(INSTALL_CHK) $(INSTALL_DIR)/tb_uc_install.sv

INSTALL_TESTS   := rules random port held mode reset
INSTALL_SEEDS   := 1 2 3
INSTALL_CYCLES  ?= 40000
INSTALL_TIMEOUT ?= 300
INSTALL_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))
INSTALL_JOBS    ?= 2
INSTALL_PAR      = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(INSTALL_JOBS))

# Warnings stay non-fatal because the bench mixes int and bit freely, and the
# RTL carries no timescale. The small build runs at 2 sets and the smallest
# fill buffer. The C++ is compiled by a make that takes the job slots of a
# parent make. At -O0 the runs take fifty times as long.
INSTALL_VFLAGS  := --cc --exe --main --timing --assert --x-initial unique --x-assign unique -Irtl/uc \
                   --top-module tb_uc_install -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -j 2 \
                   --output-split-cfuncs 2000 --output-groups 1
INSTALL_OPT     ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
INSTALL_SMALL   := -GSETS=2 -GFILL_LINES=4 -GFILL_RUNS=2

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(INSTALL_BUILD)/full/Vtb_uc_install: $(INSTALL_SRCS)
	@mkdir -p $(INSTALL_BUILD)/full
	verilator $(INSTALL_VFLAGS) --Mdir $(INSTALL_BUILD)/full $(INSTALL_SRCS) > $(INSTALL_BUILD)/full/build.log 2>&1 || \
	    { tail -40 $(INSTALL_BUILD)/full/build.log; exit 1; }
	$(MAKE) --no-print-directory $(INSTALL_PAR) -C $(INSTALL_BUILD)/full -f Vtb_uc_install.mk $(INSTALL_OPT) \
	     >> $(INSTALL_BUILD)/full/build.log 2>&1 || \
	    { tail -40 $(INSTALL_BUILD)/full/build.log; exit 1; }

$(INSTALL_BUILD)/small/Vtb_uc_install: $(INSTALL_SRCS)
	@mkdir -p $(INSTALL_BUILD)/small
	verilator $(INSTALL_VFLAGS) $(INSTALL_SMALL) --Mdir $(INSTALL_BUILD)/small $(INSTALL_SRCS) > $(INSTALL_BUILD)/small/build.log 2>&1 || \
	    { tail -40 $(INSTALL_BUILD)/small/build.log; exit 1; }
	$(MAKE) --no-print-directory $(INSTALL_PAR) -C $(INSTALL_BUILD)/small -f Vtb_uc_install.mk $(INSTALL_OPT) \
	     >> $(INSTALL_BUILD)/small/build.log 2>&1 || \
	    { tail -40 $(INSTALL_BUILD)/small/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Runs, as size__name__seed
# ----------------------------------------------------------------------------
install_word = $(word $(2),$(subst __, ,$(1)))

INSTALL_RUNS    := $(foreach size,full small,$(foreach name,$(INSTALL_TESTS),$(foreach seed,$(INSTALL_SEEDS),$(size)__$(name)__$(seed))))
INSTALL_RUN     := $(INSTALL_BUILD)/run
INSTALL_RESULTS := $(addprefix $(INSTALL_RUN)/,$(addsuffix /result,$(INSTALL_RUNS)))

# A run counts as failed unless it prints its own PASS line and exits with
# zero, so a crash, an assertion stop or a time-out never reads as a pass.
$(INSTALL_RESULTS): $(INSTALL_RUN)/%/result: $(INSTALL_BUILD)/full/Vtb_uc_install $(INSTALL_BUILD)/small/Vtb_uc_install
	@rm -rf $(@D) && mkdir -p $(@D)
	@size=$(call install_word,$*,1); name=$(call install_word,$*,2); seed=$(call install_word,$*,3); \
	 label="install_$$name.$$seed$$( [ $$size = small ] && echo _small)"; log=$(@D)/test.log; \
	 ( cd $(@D) && exec timeout -k 10 $(INSTALL_TIMEOUT) $(abspath $(INSTALL_BUILD))/$$size/Vtb_uc_install \
	   +test=$$name +seed=$$seed +cycles=$(INSTALL_CYCLES) +verilator+seed+$$seed +verilator+rand+reset+2 ) > $$log 2>&1; rc=$$?; \
	 line=$$(grep -E '^(PASS|FAIL) ' $$log | head -1); \
	 if [ $$rc -eq 124 ]; then line="FAIL $$label time-out after $(INSTALL_TIMEOUT) s, see $$log"; \
	 elif [ $$rc -ne 0 ] || [ -z "$$line" ]; then line="FAIL $$label exit code $$rc, see $$log"; \
	 else line=$$(echo "$$line" | sed -E "s/^(PASS|FAIL) [^ ]+ seed [0-9]+/\1 $$label/"); fi; \
	 echo "$$line" > $@

# ----------------------------------------------------------------------------
# Regression
# ----------------------------------------------------------------------------
.PHONY: test unit_install_test unit_install_runs
test: unit_install_test

unit_install_test:
	@rm -rf $(INSTALL_RUN) $(INSTALL_BUILD)/results.txt && mkdir -p $(INSTALL_BUILD)
	-@$(MAKE) --no-print-directory -f $(INSTALL_MK) -k $(INSTALL_PAR) unit_install_runs
	@for run in $(INSTALL_RUNS); do \
	  dir=$(INSTALL_RUN)/$$run; \
	  line=$$(head -1 $$dir/result 2>/dev/null); \
	  case "$$line" in "PASS "*|"FAIL "*) ;; *) line="FAIL install_$$run no result in $$dir";; esac; \
	  echo "$$line" | tee -a $(INSTALL_BUILD)/results.txt; \
	done; \
	pass=$$(grep -c '^PASS' $(INSTALL_BUILD)/results.txt); \
	fail=$$(grep -c '^FAIL' $(INSTALL_BUILD)/results.txt); \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

unit_install_runs: $(INSTALL_RESULTS)
