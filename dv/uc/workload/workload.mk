# ==========================================================================
# workload.mk : Kalix-UC kernel builds, Spike traces and block replay
# ==========================================================================

UCW_MK       := $(abspath $(lastword $(MAKEFILE_LIST)))
UCW_ROOT     := $(abspath $(dir $(UCW_MK))/../../..)
UCW_DIR      := $(UCW_ROOT)/dv/uc/workload
UCW_BUILD    := $(UCW_ROOT)/build/uc_workload
UCW_RUN      := $(UCW_BUILD)/run
UCW_TB_MK    := $(UCW_ROOT)/dv/uc/tb/tb.mk
# UCW_TB_COVER=1 replays on the coverage build of make test, whose data of
# these runs stays in the run folder and is not merged.
UCW_TB_COVER ?= 0
UCW_TB_BUILD ?= $(UCW_ROOT)/build/uc_tb$(if $(filter 1,$(UCW_TB_COVER)),_cov)
UCW_TB_BIN   := $(UCW_TB_BUILD)/obj/kx_uc_tb
UCW_JOBS     ?= 2
UCW_PAR       = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(UCW_JOBS))
UCW_SEED     ?= 1
UCW_TIMEOUT  ?= 600
UCW_BLOCKS   ?= 20000

UCW_CC       ?= riscv64-unknown-elf-gcc
UCW_SPIKE    ?= spike
UCW_DTC      ?= dtc
UCW_PYTHON   ?= python3

# Loop kernels of Kalix-LP, used as they are, and the rewriting kernel
UCW_LP_CASES := $(UCW_ROOT)/dv/tests/cases
UCW_CASES    := $(UCW_ROOT)/dv/uc/tests/cases
UCW_KERNELS  := loop_limit loop_long loop_break loop_trips loop_nest smc_rewrite

# Runs as thread0__thread1, or thread0__thread1__bp with the response port
# ready in 70% of the cycles
UCW_PAIRS    := smc_rewrite__loop_nest loop_nest__smc_rewrite smc_rewrite__smc_rewrite \
                loop_break__loop_trips loop_long__loop_limit loop_nest__loop_nest \
                smc_rewrite__loop_break__bp

# -fno-tree-loop-distribute-patterns keeps gcc from turning a kernel loop into
# a call to memset or memcpy, which the image does not link.
UCW_FLAGS    := -O2 -march=rv64gc -mabi=lp64d -mcmodel=medany -nostdlib -ffreestanding \
                -fno-tree-loop-distribute-patterns -Wall
UCW_LDFLAGS  := -T $(UCW_DIR)/kx_uc_kernel.ld -Wl,--no-warn-rwx-segments -lgcc
UCW_START    := $(UCW_DIR)/kx_uc_crt0.S $(UCW_DIR)/kx_uc_kernel.ld

UCW_STREAMS  := $(addprefix $(UCW_BUILD)/,$(addsuffix .stream,$(UCW_KERNELS)))
UCW_RESULTS  := $(addprefix $(UCW_RUN)/,$(addsuffix .result,$(UCW_PAIRS)))

UCW_COMMITS  := $(addprefix $(UCW_BUILD)/,$(addsuffix .commits,$(UCW_KERNELS)))

.PHONY: test-uc-workload test-uc-workload-full ucw-flow ucw-tools ucw-streams ucw-results
.INTERMEDIATE: $(UCW_COMMITS)
.SECONDARY: $(addprefix $(UCW_BUILD)/,$(addsuffix .elf,$(UCW_KERNELS)))

# --------------------------------------------------------------------------
# Entry points
# --------------------------------------------------------------------------

# The short form replays the first UCW_BLOCKS blocks of each kernel and runs
# in continuous integration. The full form replays every block. Included
# from the top Makefile, the results also go through the block's
# known-failures list into the results folder.
test-uc-workload:
	-@$(MAKE) --no-print-directory -f $(UCW_MK) ucw-flow UCW_BLOCKS=$(UCW_BLOCKS) UCW_TB_COVER=$(UCW_TB_COVER)
	@test -s $(UCW_BUILD)/results.txt || echo "FAIL uc_workload_flow no results" > $(UCW_BUILD)/results.txt
	$(if $(uc_collect),$(call uc_collect,$(UCW_BUILD)/results.txt,uc_workload))

test-uc-workload-full:
	@$(MAKE) --no-print-directory -f $(UCW_MK) ucw-flow UCW_BLOCKS=0 UCW_TIMEOUT=3600

# Each stage that fails leaves its runs without a result, and those are
# reported as failures with the log of the stage that stopped them.
ucw-flow:
	@rm -rf $(UCW_RUN)
	@mkdir -p $(UCW_RUN)
	@status=0; \
	 $(MAKE) --no-print-directory -f $(UCW_MK) ucw-tools > $(UCW_BUILD)/tools.log 2>&1 || status=1; \
	 if [ $$status -ne 0 ]; then \
	     grep -v '^make' $(UCW_BUILD)/tools.log | sed 's/^/FAIL uc_workload_tools /' > $(UCW_BUILD)/results.txt; \
	 elif ! $(MAKE) --no-print-directory -f $(UCW_TB_MK) UC_TB_BUILD=$(UCW_TB_BUILD) UC_TB_COVER=$(UCW_TB_COVER) uc-tb-build \
	          > $(UCW_BUILD)/tb_build.log 2>&1; then \
	     echo "FAIL uc_workload_tb_build see $(UCW_BUILD)/tb_build.log" > $(UCW_BUILD)/results.txt; \
	 else \
	     $(MAKE) --no-print-directory -k $(UCW_PAR) -f $(UCW_MK) ucw-results UCW_BLOCKS=$(UCW_BLOCKS); \
	     for p in $(UCW_PAIRS); do \
	         if [ -s $(UCW_RUN)/$$p.result ]; then cat $(UCW_RUN)/$$p.result; \
	         else echo "FAIL uc_workload_$${p}_s$(UCW_SEED) no block stream, see $(UCW_BUILD)/*.log"; fi; \
	     done > $(UCW_BUILD)/results.txt; \
	 fi
	@cat $(UCW_RUN)/*.log 2>/dev/null | grep '^FIGURE ' > $(UCW_BUILD)/figures.txt || true
	@cat $(UCW_BUILD)/figures.txt $(UCW_BUILD)/results.txt
	@pass=$$(grep -c '^PASS ' $(UCW_BUILD)/results.txt); \
	 fail=$$(grep -c '^FAIL ' $(UCW_BUILD)/results.txt); \
	 echo "$$pass passed, $$fail failed"; \
	 test $$fail -eq 0

ucw-tools:
	@status=0; \
	 command -v $(UCW_CC) > /dev/null || { echo "$(UCW_CC) not found (Debian package gcc-riscv64-unknown-elf)"; status=1; }; \
	 command -v $(UCW_SPIKE) > /dev/null || { echo "$(UCW_SPIKE) not found (python3 -m pip install spike)"; status=1; }; \
	 command -v $(UCW_DTC) > /dev/null || { echo "$(UCW_DTC) not found, which spike runs (Debian package device-tree-compiler)"; status=1; }; \
	 command -v $(UCW_PYTHON) > /dev/null || { echo "$(UCW_PYTHON) not found"; status=1; }; \
	 exit $$status

ucw-streams: $(UCW_STREAMS)

ucw-results: $(UCW_RESULTS)

# --------------------------------------------------------------------------
# Kernel images, commit logs and block streams
# --------------------------------------------------------------------------

$(UCW_BUILD)/%.elf: $(UCW_LP_CASES)/%.c $(UCW_START)
	@mkdir -p $(dir $@)
	@$(UCW_CC) $(UCW_FLAGS) $(UCW_DIR)/kx_uc_crt0.S $< $(UCW_LDFLAGS) -o $@ > $(UCW_BUILD)/$*.build.log 2>&1 || \
	    { cat $(UCW_BUILD)/$*.build.log; exit 1; }

$(UCW_BUILD)/%.elf: $(UCW_LP_CASES)/%.S $(UCW_START)
	@mkdir -p $(dir $@)
	@$(UCW_CC) $(UCW_FLAGS) $(UCW_DIR)/kx_uc_crt0.S $< $(UCW_LDFLAGS) -o $@ > $(UCW_BUILD)/$*.build.log 2>&1 || \
	    { cat $(UCW_BUILD)/$*.build.log; exit 1; }

$(UCW_BUILD)/%.elf: $(UCW_CASES)/%.S $(UCW_START)
	@mkdir -p $(dir $@)
	@$(UCW_CC) $(UCW_FLAGS) $(UCW_DIR)/kx_uc_crt0.S $< $(UCW_LDFLAGS) -o $@ > $(UCW_BUILD)/$*.build.log 2>&1 || \
	    { cat $(UCW_BUILD)/$*.build.log; exit 1; }

# Spike's exit code is the kernel's own, so a kernel whose check fails stops
# here. The commit logs are intermediate, so make deletes them once the
# streams are written.
$(UCW_BUILD)/%.commits: $(UCW_BUILD)/%.elf
	@timeout 300 $(UCW_SPIKE) --isa=rv64gc --log-commits --log=$@ $< > $(UCW_BUILD)/$*.spike.log 2>&1 || \
	    { echo "spike exit code $$? for $<"; cat $(UCW_BUILD)/$*.spike.log; rm -f $@; exit 1; }

$(UCW_BUILD)/%.stream: $(UCW_BUILD)/%.commits $(UCW_DIR)/kx_uc_stream.py
	@$(UCW_PYTHON) $(UCW_DIR)/kx_uc_stream.py $< $@ > $(UCW_BUILD)/$*.stream.log 2>&1; status=$$?; \
	    cat $(UCW_BUILD)/$*.stream.log; test $$status -eq 0 || { rm -f $@; exit 1; }

# --------------------------------------------------------------------------
# Replay
# --------------------------------------------------------------------------

# A run passes only with its own PASS line, a zero exit code, no simulator
# error and no protocol warning, so a crash, an assertion stop or a
# time-out is a failure. The bench names every run workload_s<seed>, so
# the verdict and the figures are renamed after the pair.
ucw_pair = $(subst __, ,$(1))

$(UCW_RUN)/%.result: $(UCW_TB_BIN) $(UCW_STREAMS)
	@mkdir -p $(UCW_RUN)
	@first=$(word 1,$(call ucw_pair,$*)); second=$(word 2,$(call ucw_pair,$*)); \
	 name=uc_workload_$*_s$(UCW_SEED); log=$(UCW_RUN)/$*.log; \
	 ready=$(if $(word 3,$(call ucw_pair,$*)),700,1000); \
	 timeout $(UCW_TIMEOUT) $(UCW_TB_BIN) +test=workload +seed=$(UCW_SEED) +verilator+seed+$(UCW_SEED) \
	     +verilator+rand+reset+2 +verilator+error+limit+100 +blocks=$(UCW_BLOCKS) +rsp_ready=$$ready \
	     +verilator+coverage+file+$(UCW_RUN)/$*.dat \
	     +stream0=$(UCW_BUILD)/$$first.stream +stream1=$(UCW_BUILD)/$$second.stream > $$log.raw 2>&1; rc=$$?; \
	 sed "s/^\(PASS\|FAIL\|FIGURE\) workload_s$(UCW_SEED)\b/\1 $$name/" $$log.raw > $$log; rm -f $$log.raw; \
	 line=$$(grep -E '^(PASS|FAIL) ' $$log | head -1); \
	 simerr=$$(grep -m 1 -E '^(\[[0-9]+\] )?%Error|KX_UC_PROTOCOL' $$log); \
	 if [ $$rc -eq 124 ]; then line="FAIL $$name time-out after $(UCW_TIMEOUT) s"; \
	 elif [ -n "$$simerr" ]; then line="FAIL $$name simulator error: $$simerr"; \
	 elif [ $$rc -ne 0 ] || [ -z "$$line" ]; then line="FAIL $$name exit code $$rc without a verdict"; fi; \
	 echo "$$line" > $@
