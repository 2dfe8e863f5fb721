# ============================================================================
# unit.mk : Training unit testbench build and run
# ============================================================================

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
UPDATE_DIR     := dv/tg/unit/update
UPDATE_BUILD   := build/tg_update
UPDATE_SRCS    := rtl/tg/kx_tg_hash.v rtl/tg/kx_tg_update_slot.v rtl/tg/kx_tg_update.v \
                  rtl/tg/chk/kx_tg_update_chk.sv $(UPDATE_DIR)/tb_kx_tg_update.sv
UPDATE_TESTS   := rule1 rule2_useful use_alt use_alt_saturate gen_mismatch gen_alias \
                  alloc_tables alloc_fail alloc_both forward_1 forward_2 forward_slots \
                  base_shared en_clear record_invalid slot1_live stall
UPDATE_RANDOM  := random random_dense reset_traffic
UPDATE_SEEDS   := 1 2 3
UPDATE_TIMEOUT ?= 300

# Warnings stay non-fatal because the RTL carries no timescale. State starts
# random, with a seed of its own per run.
UPDATE_VFLAGS  := --binary --timing --assert --x-initial unique --x-assign unique -Irtl/tg \
                  --top-module tb_kx_tg_update -Wno-fatal -Wno-lint -Wno-style \
                  --output-split-cfuncs 2000 --output-groups 2 \
                  $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j 2)

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
.PHONY: test

$(UPDATE_BUILD)/sim/Vtb_kx_tg_update: $(UPDATE_SRCS)
	@mkdir -p $(UPDATE_BUILD)/sim
	verilator $(UPDATE_VFLAGS) --Mdir $(UPDATE_BUILD)/sim $(UPDATE_SRCS) \
	  > $(UPDATE_BUILD)/sim/build.log 2>&1 || { tail -40 $(UPDATE_BUILD)/sim/build.log; exit 1; }

# Every run leaves one line, PASS or FAIL, then update_<test>[.<seed>]. A
# failed build, a crash, a time-out, a failed assertion or a run without a
# result line is a FAIL.
test:
	@mkdir -p $(UPDATE_BUILD)/run
	@rm -f $(UPDATE_BUILD)/results.txt
	@if ! $(MAKE) --no-print-directory -f $(lastword $(MAKEFILE_LIST)) \
	     $(UPDATE_BUILD)/sim/Vtb_kx_tg_update; then \
	  echo "FAIL update_build see $(UPDATE_BUILD)/sim/build.log" | tee $(UPDATE_BUILD)/results.txt; \
	  exit 1; \
	fi
	@for run in $(UPDATE_TESTS) $(foreach name,$(UPDATE_RANDOM),$(addprefix $(name).,$(UPDATE_SEEDS))); do \
	  name=$${run%%.*}; seed=$${run#*.}; [ "$$seed" = "$$run" ] && seed=1; \
	  log=$(UPDATE_BUILD)/run/$$run.log; label=update_$$run; \
	  timeout -k 10 $(UPDATE_TIMEOUT) $(UPDATE_BUILD)/sim/Vtb_kx_tg_update +test=$$name +seed=$$seed \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	  if [ $$rc -eq 124 ]; then \
	    line="FAIL $$label time-out after $(UPDATE_TIMEOUT) s, see $$log"; \
	  elif [ $$rc -ne 0 ] || [ -z "$$line" ] || grep -q '%Error\|Assertion failed' $$log; then \
	    line="FAIL $$label exit code $$rc, see $$log"; \
	  else \
	    line=$$(echo "$$line" | sed -E "s/^(PASS|FAIL) [^:]+:/\1 $$label/"); \
	  fi; \
	  echo "$$line" | tee -a $(UPDATE_BUILD)/results.txt; \
	done
	@pass=$$(grep -c '^PASS' $(UPDATE_BUILD)/results.txt); \
	 fail=$$(grep -c '^FAIL' $(UPDATE_BUILD)/results.txt); \
	 echo "$$pass passed, $$fail failed"; \
	 [ $$fail -eq 0 ]
