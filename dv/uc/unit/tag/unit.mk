# ============================================================================
# unit.mk : Tag and invalidation unit testbench
# ============================================================================

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
TAG_DIR        := dv/uc/unit/tag
TAG_BUILD      := build/uc_tag
TAG_SRCS       := rtl/uc/kx_uc_tag.v rtl/uc/kx_uc_inval.v \
                  rtl/uc/chk/kx_uc_tag_chk.sv rtl/uc/chk/kx_uc_inval_chk.sv \
                  $(TAG_DIR)/tb_uc_tag.sv
TAG_SEEDS      := 1 2 3 4

# The bench only drives legal traffic, and the bound checkers compare every
# output and next state against their own reference. Low C++ optimisation
# keeps the build short, because the checker loops unroll over every entry.
# The C++ make takes the job slots of a parent make.
TAG_VFLAGS     := --cc --exe --main --timing --assert --x-initial unique --x-assign unique -Irtl/uc \
                  --top-module tb_uc_tag -Wno-fatal -Wno-lint -Wno-style -j 2 \
                  --output-split-cfuncs 2000 --output-groups 1
TAG_OPT        ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TAG_PAR         = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j2)

# Full size and the 2-set size of the formal proofs
TAG_SIZES      := full small
TAG_GEN_full   := -GSETS=32
TAG_GEN_small  := -GSETS=2

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
.PHONY: test

$(TAG_BUILD)/%/Vtb_uc_tag: $(TAG_SRCS)
	@mkdir -p $(TAG_BUILD)/$*
	verilator $(TAG_VFLAGS) $(TAG_GEN_$*) --Mdir $(TAG_BUILD)/$* $(TAG_SRCS) > $(TAG_BUILD)/$*/build.log 2>&1 || \
	    { tail -40 $(TAG_BUILD)/$*/build.log; exit 1; }
	$(MAKE) --no-print-directory $(TAG_PAR) -C $(TAG_BUILD)/$* -f Vtb_uc_tag.mk $(TAG_OPT) >> $(TAG_BUILD)/$*/build.log 2>&1 || \
	    { tail -40 $(TAG_BUILD)/$*/build.log; exit 1; }

# Every run leaves one PASS or FAIL line named tag_<size>_random.<seed>, and
# a crash, a failed assertion or a run without a result line is a FAIL.
test: $(foreach size,$(TAG_SIZES),$(TAG_BUILD)/$(size)/Vtb_uc_tag)
	@rm -f $(TAG_BUILD)/results.txt
	@for size in $(TAG_SIZES); do for seed in $(TAG_SEEDS); do \
	  name=tag_$${size}_random.$$seed; \
	  log=$(TAG_BUILD)/$$size/random.$$seed.log; \
	  $(TAG_BUILD)/$$size/Vtb_uc_tag +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	  detail=$$(sed -n 's/^PASS //p' $$log | tail -1); \
	  if [ -z "$$detail" ] || grep -q '%Error\|Assertion failed' $$log; then \
	    line="FAIL $$name see $$log"; else line="PASS $$name $$detail"; fi; \
	  echo "$$line" | tee -a $(TAG_BUILD)/results.txt; \
	done; done
	@! grep -q '^FAIL' $(TAG_BUILD)/results.txt
