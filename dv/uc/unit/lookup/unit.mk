# ============================================================================
# unit.mk : Lookup and response queue unit testbench
# ============================================================================

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
LOOKUP_DIR     := dv/uc/unit/lookup
LOOKUP_BUILD   := build/uc_lookup
LOOKUP_SRCS    := rtl/uc/kx_uc_lookup_trim.v rtl/uc/kx_uc_lookup.v rtl/uc/kx_uc_rsp.v \
                  rtl/uc/chk/kx_uc_lookup_chk.sv rtl/uc/chk/kx_uc_rsp_chk.sv \
                  $(LOOKUP_DIR)/tb_kx_uc_lookup.sv
LOOKUP_TESTS   := random backpressure redirect stream
LOOKUP_SEEDS   := 1 2 3

# Warnings stay non-fatal because the RTL carries no timescale. State starts
# random, with a seed of its own per run. The C++ is compiled by a make that
# takes the job slots of a parent make.
LOOKUP_VFLAGS  := --cc --exe --main --timing --assert --x-initial unique --x-assign unique -Irtl/uc \
                  --top-module tb_kx_uc_lookup -Wno-fatal -Wno-lint -Wno-style -j 2 --output-groups 8
LOOKUP_OPT     ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
LOOKUP_PAR      = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j2)

# The default bench has 4 sets and 4 response entries, the small one 2 sets
# and 5 entries.
LOOKUP_SIZES   := default small
LOOKUP_GEN_default :=
LOOKUP_GEN_small   := -GSETS=2 -GRSP_DEPTH=5

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
.PHONY: test

$(LOOKUP_BUILD)/%/Vtb_kx_uc_lookup: $(LOOKUP_SRCS)
	@mkdir -p $(LOOKUP_BUILD)/$*
	verilator $(LOOKUP_VFLAGS) $(LOOKUP_GEN_$*) --Mdir $(LOOKUP_BUILD)/$* $(LOOKUP_SRCS) > $(LOOKUP_BUILD)/$*/build.log 2>&1 || \
	    { tail -40 $(LOOKUP_BUILD)/$*/build.log; exit 1; }
	$(MAKE) --no-print-directory $(LOOKUP_PAR) -C $(LOOKUP_BUILD)/$* -f Vtb_kx_uc_lookup.mk $(LOOKUP_OPT) \
	     >> $(LOOKUP_BUILD)/$*/build.log 2>&1 || \
	    { tail -40 $(LOOKUP_BUILD)/$*/build.log; exit 1; }

# Every run leaves one line, PASS or FAIL, then lookup_<test>[_small].<seed>.
# A crash, a failed assertion or a run without a result line is a FAIL.
test: $(foreach size,$(LOOKUP_SIZES),$(LOOKUP_BUILD)/$(size)/Vtb_kx_uc_lookup)
	@rm -f $(LOOKUP_BUILD)/results.txt
	@for size in $(LOOKUP_SIZES); do for name in $(LOOKUP_TESTS); do for seed in $(LOOKUP_SEEDS); do \
	  log=$(LOOKUP_BUILD)/$$size/$$name.$$seed.log; \
	  label=lookup_$$name$$( [ $$size = small ] && echo _small ).$$seed; \
	  $(LOOKUP_BUILD)/$$size/Vtb_kx_uc_lookup +test=$$name +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $$log 2>&1; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	  status=$${line%% *}; \
	  if [ -z "$$line" ] || grep -q '%Error\|Assertion failed' $$log; then \
	    status=FAIL; line="see $$log"; else line=$${line#*: }; fi; \
	  echo "$$status $$label $$line" | tee -a $(LOOKUP_BUILD)/results.txt; \
	done; done; done
	@! grep -q '^FAIL' $(LOOKUP_BUILD)/results.txt
