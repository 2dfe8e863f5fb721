# ==========================================================================
# workload.mk : Kalix-TG kernels, Spike traces and front-end replay
# ==========================================================================

TGW_MK       := $(abspath $(lastword $(MAKEFILE_LIST)))
TGW_ROOT     := $(abspath $(dir $(TGW_MK))/../../..)
TGW_DIR      := $(TGW_ROOT)/dv/tg/workload
TGW_CASES    := $(TGW_ROOT)/dv/tests/cases
TGW_BUILD    := $(TGW_ROOT)/build/tg_workload
TGW_RUN      := $(TGW_BUILD)/run
TGW_TB_MK    := $(TGW_ROOT)/dv/tg/tb/tb.mk
# TGW_TB_COVER=1 replays on the coverage build of make test-tg, whose data of
# these runs stays in the run folder and is not merged.
TGW_TB_COVER ?= 0
TGW_TB_BUILD ?= $(TGW_ROOT)/build/tg_tb
TGW_TB_BIN   := $(TGW_TB_BUILD)/default/obj/kx_tg_tb
TGW_JOBS     ?= 2
TGW_SEED     ?= 1
TGW_TIMEOUT  ?= 600
TGW_TARGET   ?= 20

# Correct-path blocks replayed per kernel, 0 for the whole stream
WL_LIMIT     ?= 20000

TGW_CC       ?= riscv64-unknown-elf-gcc
TGW_SPIKE    ?= spike
TGW_DTC      ?= dtc
TGW_PYTHON   ?= python3

# Kernels of this block, then the loop kernels of Kalix-LP as they are
TGW_OWN      := tg_sort tg_search tg_corr
TGW_LOOPS    := loop_limit loop_long loop_break loop_trips loop_nest
TGW_KERNELS  := $(TGW_OWN) $(TGW_LOOPS)

# Optional runs of two kernels, thread0__thread1, outside the totals
TGW_PAIRS    ?=

# -fno-tree-loop-distribute-patterns keeps gcc from turning a kernel loop into
# a call to memset or memcpy, which the image does not link.
TGW_FLAGS    := -O2 -march=rv64gc -mabi=lp64d -mcmodel=medany -nostdlib -ffreestanding \
                -fno-tree-loop-distribute-patterns -Wall
TGW_LDFLAGS  := -T $(TGW_DIR)/kx_tg_kernel.ld -Wl,--no-warn-rwx-segments -lgcc
TGW_START    := $(TGW_DIR)/kx_tg_crt0.S $(TGW_DIR)/kx_tg_kernel.ld

TGW_RUNS     := $(TGW_KERNELS) $(TGW_PAIRS)
TGW_STREAMS  := $(addprefix $(TGW_BUILD)/,$(addsuffix .stream,$(TGW_KERNELS)))
TGW_RESULTS  := $(addprefix $(TGW_RUN)/,$(addsuffix .result,$(TGW_RUNS)))
TGW_COMMITS  := $(addprefix $(TGW_BUILD)/,$(addsuffix .commits,$(TGW_KERNELS)))

.PHONY: test test-full tgw-tools tgw-streams tgw-results
.DELETE_ON_ERROR:
.INTERMEDIATE: $(TGW_COMMITS)
.SECONDARY: $(addprefix $(TGW_BUILD)/,$(addsuffix .elf,$(TGW_KERNELS)))

# --------------------------------------------------------------------------
# Flow
# --------------------------------------------------------------------------

# The short form replays the first WL_LIMIT blocks of each kernel and runs
# in continuous integration. A stage that fails leaves its runs without a
# result, and each of them is then a failure that names the stage's log.
test:
	@rm -rf $(TGW_RUN)
	@mkdir -p $(TGW_RUN)
	@if ! $(MAKE) --no-print-directory -f $(TGW_MK) tgw-tools > $(TGW_BUILD)/tools.log 2>&1; then \
	     grep -v '^make' $(TGW_BUILD)/tools.log | sed 's/^/FAIL workload_tg_tools /' > $(TGW_BUILD)/results.txt; \
	 elif ! $(MAKE) --no-print-directory -f $(TGW_TB_MK) TG_TB_BUILD=$(TGW_TB_BUILD) \
	          TG_TB_COVERAGE=$(TGW_TB_COVER) $(TGW_TB_BIN) \
	          > $(TGW_BUILD)/tb_build.log 2>&1; then \
	     echo "FAIL workload_tg_tb_build see $(TGW_BUILD)/tb_build.log" > $(TGW_BUILD)/results.txt; \
	 else \
	     $(MAKE) --no-print-directory -k $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(TGW_JOBS)) -f $(TGW_MK) tgw-results; \
	     for k in $(TGW_RUNS); do \
	         if [ -s $(TGW_RUN)/$$k.result ]; then cat $(TGW_RUN)/$$k.result; \
	         else echo "FAIL workload_tg_$$k no block stream, see $(TGW_BUILD)/*.log"; fi; \
	     done > $(TGW_BUILD)/results.txt; \
	 fi
	@cat $(TGW_RUN)/*.log 2>/dev/null | grep '^FIGURE ' > $(TGW_BUILD)/figures.txt || true
	@passed=$$(sed -n 's/^PASS workload_tg_\([^ ]*\).*/\1/p' $(TGW_BUILD)/results.txt | tr '\n' ' '); \
	 awk -v kernels="$(TGW_KERNELS)" -v passed="$$passed" -v target=$(TGW_TARGET) \
	     -v figures=$(TGW_BUILD)/figures.txt "$$TGW_TOTALS" $(TGW_BUILD)/figures.txt >> $(TGW_BUILD)/results.txt
	@cat $(TGW_BUILD)/figures.txt $(TGW_BUILD)/results.txt
	@pass=$$(grep -c '^PASS ' $(TGW_BUILD)/results.txt); \
	 fail=$$(grep -c '^FAIL ' $(TGW_BUILD)/results.txt); \
	 echo "$$pass passed, $$fail failed"; \
	 test $$fail -eq 0

# The full form replays every block, outside continuous integration.
test-full:
	@$(MAKE) --no-print-directory -f $(TGW_MK) test WL_LIMIT=0 TGW_TIMEOUT=3600

tgw-tools:
	@status=0; \
	 command -v $(TGW_CC) > /dev/null || { echo "$(TGW_CC) not found (Debian package gcc-riscv64-unknown-elf)"; status=1; }; \
	 command -v $(TGW_SPIKE) > /dev/null || { echo "$(TGW_SPIKE) not found (python3 -m pip install spike)"; status=1; }; \
	 command -v $(TGW_DTC) > /dev/null || { echo "$(TGW_DTC) not found, which spike runs (Debian package device-tree-compiler)"; status=1; }; \
	 command -v $(TGW_PYTHON) > /dev/null || { echo "$(TGW_PYTHON) not found (Debian package python3)"; status=1; }; \
	 exit $$status

tgw-streams: $(TGW_STREAMS)

tgw-results: $(TGW_RESULTS)

# --------------------------------------------------------------------------
# Totals
# --------------------------------------------------------------------------

# Sums the figures of the kernels whose runs passed, appends the totals to
# the figures file and prints the verdict of the total target. The figures
# of a failed run are left out, so that run fails the total as well.
define TGW_TOTALS_AWK
$$3 == "branches"           { seen[$$2] = 1; branches[$$2] = $$4 }
$$3 == "tg_mispredicts"     { tage[$$2] = $$4 }
$$3 == "gshare_mispredicts" { gshare[$$2] = $$4 }
END {
    count = split(kernels, list, " ")
    split(passed, good, " ")
    for (i in good)
        pass[good[i]] = 1
    for (i = 1; i <= count; i++) {
        k = list[i]
        if ((k in seen) && (k in pass)) {
            found++
            all_branches += branches[k]
            all_tage     += tage[k]
            all_gshare   += gshare[k]
        }
    }
    reduction = (all_gshare > 0 ? 100 * (all_gshare - all_tage) / all_gshare : 0)
    met = found == count && all_branches > 0 && reduction >= target
    printf "FIGURE total kernels %d/%d\n", found, count >> figures
    printf "FIGURE total branches %d\n", all_branches >> figures
    printf "FIGURE total tg_mispredicts %d\n", all_tage >> figures
    printf "FIGURE total tg_mpki %.3f\n", (all_branches > 0 ? 1000 * all_tage / all_branches : 0) >> figures
    printf "FIGURE total gshare_mispredicts %d\n", all_gshare >> figures
    printf "FIGURE total gshare_mpki %.3f\n", (all_branches > 0 ? 1000 * all_gshare / all_branches : 0) >> figures
    printf "FIGURE total reduction_pct %.2f\n", reduction >> figures
    printf "FIGURE total target_reduction_%dpct %s\n", target, (met ? "met" : "missed") >> figures
    if (met)
        printf "PASS workload_tg_total reduction %.2f%%, target %d%%\n", reduction, target
    else if (found < count)
        printf "FAIL workload_tg_total figures of %d of %d kernels from passing runs\n", found, count
    else
        printf "FAIL workload_tg_total reduction %.2f%% below the %d%% target\n", reduction, target
}
endef
export TGW_TOTALS := $(TGW_TOTALS_AWK)

# --------------------------------------------------------------------------
# Kernel images, commit logs and block streams
# --------------------------------------------------------------------------

$(TGW_BUILD)/%.elf: $(TGW_CASES)/%.c $(TGW_START)
	@mkdir -p $(dir $@)
	@$(TGW_CC) $(TGW_FLAGS) $(TGW_DIR)/kx_tg_crt0.S $< $(TGW_LDFLAGS) -o $@ > $(TGW_BUILD)/$*.build.log 2>&1 || \
	    { cat $(TGW_BUILD)/$*.build.log; exit 1; }

$(TGW_BUILD)/%.elf: $(TGW_CASES)/%.S $(TGW_START)
	@mkdir -p $(dir $@)
	@$(TGW_CC) $(TGW_FLAGS) $(TGW_DIR)/kx_tg_crt0.S $< $(TGW_LDFLAGS) -o $@ > $(TGW_BUILD)/$*.build.log 2>&1 || \
	    { cat $(TGW_BUILD)/$*.build.log; exit 1; }

# Spike's exit code is the kernel's own, so a kernel whose check fails stops
# here. The commit logs are intermediate, so make deletes them once the
# streams are written.
$(TGW_BUILD)/%.commits: $(TGW_BUILD)/%.elf
	@timeout 300 $(TGW_SPIKE) --isa=rv64gc --log-commits --log=$@ $< > $(TGW_BUILD)/$*.spike.log 2>&1 || \
	    { echo "spike exit code $$? for $<"; cat $(TGW_BUILD)/$*.spike.log; rm -f $@; exit 1; }

$(TGW_BUILD)/%.stream: $(TGW_BUILD)/%.commits $(TGW_BUILD)/%.elf $(TGW_DIR)/kx_tg_stream.py
	@$(TGW_PYTHON) $(TGW_DIR)/kx_tg_stream.py $(TGW_BUILD)/$*.elf $< $@ > $(TGW_BUILD)/$*.stream.log 2>&1; \
	    status=$$?; cat $(TGW_BUILD)/$*.stream.log; test $$status -eq 0 || { rm -f $@; exit 1; }

# --------------------------------------------------------------------------
# Replay
# --------------------------------------------------------------------------

# A run passes only with its own PASS line, a zero exit code, no simulator
# error and no protocol warning, because the replay never makes a protocol
# error. The verdict is renamed after the kernel or pair.
tgw_empty   :=
tgw_space   := $(tgw_empty) $(tgw_empty)
tgw_comma   := ,
tgw_streams = $(subst $(tgw_space),$(tgw_comma),$(addprefix $(TGW_BUILD)/,$(addsuffix .stream,$(subst __, ,$(1)))))

.SECONDEXPANSION:
$(TGW_RUN)/%.result: $(TGW_TB_BIN) $$(addprefix $(TGW_BUILD)/,$$(addsuffix .stream,$$(subst __, ,$$*)))
	@mkdir -p $(TGW_RUN)
	@name=workload_tg_$*; log=$(TGW_RUN)/$*.log; \
	 timeout $(TGW_TIMEOUT) $(TGW_TB_BIN) +test=workload +stream=$(call tgw_streams,$*) +kernel=$* \
	     +limit=$(WL_LIMIT) +seed=$(TGW_SEED) +verilator+seed+$(TGW_SEED) +verilator+rand+reset+2 \
	     +verilator+error+limit+100 $(if $(filter 1,$(TGW_TB_COVER)),+verilator+coverage+file+$(TGW_RUN)/$*.dat) \
	     > $$log 2>&1; rc=$$?; \
	 line=$$(grep -m 1 -E '^(PASS|FAIL) ' $$log | sed -E "s/^(PASS|FAIL) [^ ]+/\1 $$name/"); \
	 simerr=$$(grep -m 1 -E '%Error|KX_TG_PROTOCOL' $$log); \
	 if [ $$rc -eq 124 ]; then line="FAIL $$name time-out after $(TGW_TIMEOUT) s"; \
	 elif [ -n "$$simerr" ]; then line="FAIL $$name simulator error: $$simerr"; \
	 elif [ $$rc -ne 0 ] || [ -z "$$line" ]; then line="FAIL $$name exit code $$rc without a verdict"; fi; \
	 echo "$$line" > $@
