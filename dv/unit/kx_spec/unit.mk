# ============================================================================
# unit.mk : kx_spec unit testbench build and run
# ============================================================================

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
SPEC_DIR       := dv/unit/kx_spec
SPEC_BUILD     := build/unit_spec
SPEC_RTL       ?= $(shell grep -E '^rtl/kx_spec[a-z_]*\.v' rtl/kx.f)
# The checker is compiled in only when it binds itself into kx_spec.
SPEC_CHK       := $(shell grep -lE '^[[:space:]]*bind[[:space:]]+kx_spec[[:space:]]' rtl/chk/kx_spec_chk.sv 2>/dev/null)
SPEC_SRCS      := $(SPEC_RTL) $(SPEC_CHK) $(SPEC_DIR)/tb_kx_spec.sv

SPEC_TESTS     := reset_inputs append_retire orphan both_slots rewind_full rewind_n \
                  merge_older younger_ignored equal_point wrap_merge pending_other \
                  correction kill_walk flush_walk random random_quiet
SPEC_SEEDS     := 1 2 3
SPEC_TIMEOUT   := 300

# Warnings stay non-fatal because the RTL carries no timescale and the bench
# mixes int and bit freely. Low C++ optimisation keeps the build within a few
# minutes, since the flattened per-entry arrays make very large sources.
SPEC_VFLAGS    := --binary --assert --x-initial unique --x-assign unique -Irtl \
                  --top-module tb_kx_spec -Wno-fatal -j 2 \
                  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
SPEC_SMALL     := -GSETS=2 -GFTQ_DEPTH=3 -GLOG_DEPTH=6 -GLOG_BANKS=2

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(SPEC_BUILD)/full/Vtb_kx_spec: $(SPEC_SRCS)
	@mkdir -p $(SPEC_BUILD)/full
	verilator $(SPEC_VFLAGS) --Mdir $(SPEC_BUILD)/full $(SPEC_SRCS) > $(SPEC_BUILD)/full/build.log 2>&1 \
	  || { tail -40 $(SPEC_BUILD)/full/build.log; exit 1; }

$(SPEC_BUILD)/small/Vtb_kx_spec: $(SPEC_SRCS)
	@mkdir -p $(SPEC_BUILD)/small
	verilator $(SPEC_VFLAGS) $(SPEC_SMALL) --Mdir $(SPEC_BUILD)/small $(SPEC_SRCS) > $(SPEC_BUILD)/small/build.log 2>&1 \
	  || { tail -40 $(SPEC_BUILD)/small/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
# A run counts as failed unless it prints its own PASS line, so a crash, an
# assertion stop or a timeout never reads as a pass.
.PHONY: test unit_spec_test
test: unit_spec_test

unit_spec_test: $(SPEC_BUILD)/full/Vtb_kx_spec $(SPEC_BUILD)/small/Vtb_kx_spec
	@rm -f $(SPEC_BUILD)/results.txt; \
	for size in full small; do \
	  for name in $(SPEC_TESTS); do \
	    case $$name in random*) seeds="$(SPEC_SEEDS)";; *) seeds=1;; esac; \
	    for seed in $$seeds; do \
	      label=$$name; [ $$size = small ] && label=$${name}_small; \
	      case $$name in random*) label=$$label.$$seed;; esac; \
	      log=$(SPEC_BUILD)/$$size/$$label.log; \
	      timeout $(SPEC_TIMEOUT) $(SPEC_BUILD)/$$size/Vtb_kx_spec +test=$$name +seed=$$seed \
	        +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	      grep '^FIGURE ' $$log; \
	      line=$$(grep -E '^(PASS|FAIL) ' $$log | head -1); \
	      if [ $$rc -ne 0 ] || [ -z "$$line" ]; then \
	        line="FAIL $$label exit code $$rc, see $$log"; \
	      else \
	        line=$$(echo "$$line" | sed -E "s/^(PASS|FAIL) [^ ]+/\1 $$label/"); \
	      fi; \
	      echo "$$line" | tee -a $(SPEC_BUILD)/results.txt; \
	    done; \
	  done; \
	done; \
	pass=$$(grep -c '^PASS' $(SPEC_BUILD)/results.txt); \
	fail=$$(grep -c '^FAIL' $(SPEC_BUILD)/results.txt); \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
