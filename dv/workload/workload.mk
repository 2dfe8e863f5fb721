# ==========================================================================
# workload.mk : loop-kernel builds, Spike traces and stream replay
# ==========================================================================

WL_ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
WL_MK       := $(abspath $(lastword $(MAKEFILE_LIST)))
WL_DIR      := $(WL_ROOT)/dv/workload
WL_CASES    := $(WL_ROOT)/dv/tests/cases
WL_BUILD    := $(WL_ROOT)/build/workload
WL_RUN      := $(WL_BUILD)/run
# WL_TB_COVER=1 replays on the coverage build of make test, whose data of
# these runs stays in the run folder and is not merged.
WL_TB_COVER ?= 0
WL_TB_BUILD ?= $(WL_ROOT)/build/tb$(if $(filter 1,$(WL_TB_COVER)),_cov)
WL_TB_BIN   := $(WL_TB_BUILD)/obj/kx_tb
WL_JOBS     ?= 4
WL_PAR       = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j$(WL_JOBS))
WL_SEED     ?= 1
WL_TIMEOUT  ?= 900
WL_LIMIT    ?= 60000

RV_CC       ?= riscv64-unknown-elf-gcc
SPIKE       ?= spike
DTC         ?= dtc
PYTHON      ?= python3

WL_KERNELS  := loop_limit loop_long loop_break loop_trips loop_nest

# -fno-tree-loop-distribute-patterns keeps gcc from turning a kernel loop into
# a call to memset or memcpy, which the image does not link.
RV_FLAGS    := -O2 -march=rv64gc -mabi=lp64d -mcmodel=medany -nostdlib -ffreestanding \
               -fno-tree-loop-distribute-patterns -Wall
RV_LDFLAGS  := -T $(WL_DIR)/kx_kernel.ld -Wl,--no-warn-rwx-segments -lgcc
WL_START    := $(WL_DIR)/kx_crt0.S $(WL_DIR)/kx_kernel.ld

WL_STREAMS  := $(addprefix $(WL_BUILD)/,$(addsuffix .stream,$(WL_KERNELS)))
WL_RESULTS  := $(addprefix $(WL_RUN)/,$(addsuffix .result,$(WL_KERNELS)))

.PHONY: test tools streams results model-replay
.DELETE_ON_ERROR:
.SECONDARY:

# --------------------------------------------------------------------------
# Flow
# --------------------------------------------------------------------------

# Each stage that fails leaves the kernel without a result, which is then
# reported as a failure with the log of the stage that stopped it.
test:
	@rm -rf $(WL_RUN)
	@mkdir -p $(WL_RUN)
	@status=0; \
	 $(MAKE) --no-print-directory -f $(WL_MK) tools > $(WL_BUILD)/tools.log 2>&1 || status=1; \
	 if [ $$status -ne 0 ]; then \
	     grep -v '^make' $(WL_BUILD)/tools.log; \
	     grep -v '^make' $(WL_BUILD)/tools.log | sed 's/^/FAIL workload_tools /' > $(WL_BUILD)/results.txt; \
	 elif ! $(MAKE) --no-print-directory -f $(WL_ROOT)/dv/tb/tb.mk TB_BUILD=$(WL_TB_BUILD) TB_COVER=$(WL_TB_COVER) tb-build; then \
	     echo "FAIL workload_tb_build see $(WL_TB_BUILD)/build.log" > $(WL_BUILD)/results.txt; \
	 else \
	     $(MAKE) --no-print-directory -k $(WL_PAR) -f $(WL_MK) results; \
	     for k in $(WL_KERNELS); do \
	         if [ -f $(WL_RUN)/$$k.result ]; then cat $(WL_RUN)/$$k.result; \
	         else echo "FAIL workload_$${k}_s$(WL_SEED) no branch stream, see $(WL_BUILD)/$$k.*.log"; fi; \
	     done > $(WL_BUILD)/results.txt; \
	 fi
	@cat $(WL_RUN)/*.log 2>/dev/null | grep '^FIGURE ' > $(WL_BUILD)/figures.txt || true
	@cat $(WL_RUN)/*.log 2>/dev/null | grep '^SITE ' > $(WL_BUILD)/sites.txt || true
	@awk -v kernels=$(words $(WL_KERNELS)) -f $(WL_DIR)/kx_totals.awk $(WL_BUILD)/figures.txt >> $(WL_BUILD)/figures.txt
	@cat $(WL_BUILD)/sites.txt $(WL_BUILD)/figures.txt $(WL_BUILD)/results.txt
	@pass=$$(grep -c '^PASS ' $(WL_BUILD)/results.txt); \
	 fail=$$(grep -c '^FAIL ' $(WL_BUILD)/results.txt); \
	 echo "$$pass passed, $$fail failed"; \
	 test $$fail -eq 0

tools:
	@status=0; \
	 command -v $(RV_CC) > /dev/null || { echo "$(RV_CC) not found (Debian package gcc-riscv64-unknown-elf)"; status=1; }; \
	 command -v $(SPIKE) > /dev/null || { echo "$(SPIKE) not found (python3 -m pip install spike)"; status=1; }; \
	 command -v $(DTC) > /dev/null || { echo "$(DTC) not found, which spike runs (Debian package device-tree-compiler)"; status=1; }; \
	 command -v $(PYTHON) > /dev/null || { echo "$(PYTHON) not found"; status=1; }; \
	 exit $$status

streams: $(WL_STREAMS)

results: $(WL_RESULTS)

# --------------------------------------------------------------------------
# Kernel images, commit logs and branch streams
# --------------------------------------------------------------------------

$(WL_BUILD)/%.elf: $(WL_CASES)/%.c $(WL_START)
	@mkdir -p $(dir $@)
	@echo "compile $*"
	@$(RV_CC) $(RV_FLAGS) $(WL_DIR)/kx_crt0.S $< $(RV_LDFLAGS) -o $@ > $(WL_BUILD)/$*.build.log 2>&1 || \
	    { cat $(WL_BUILD)/$*.build.log; exit 1; }

$(WL_BUILD)/%.elf: $(WL_CASES)/%.S $(WL_START)
	@mkdir -p $(dir $@)
	@echo "assemble $*"
	@$(RV_CC) $(RV_FLAGS) $(WL_DIR)/kx_crt0.S $< $(RV_LDFLAGS) -o $@ > $(WL_BUILD)/$*.build.log 2>&1 || \
	    { cat $(WL_BUILD)/$*.build.log; exit 1; }

# Spike's exit code is the kernel's own, so a kernel whose check fails stops here.
$(WL_BUILD)/%.commits: $(WL_BUILD)/%.elf
	@echo "spike $*"
	@timeout 300 $(SPIKE) --isa=rv64gc --log-commits --log=$@ $< > $(WL_BUILD)/$*.spike.log 2>&1 || \
	    { echo "spike exit code $$? for $<"; cat $(WL_BUILD)/$*.spike.log; rm -f $@; exit 1; }

$(WL_BUILD)/%.stream: $(WL_BUILD)/%.commits $(WL_DIR)/kx_stream.py
	@$(PYTHON) $(WL_DIR)/kx_stream.py $< $@ > $(WL_BUILD)/$*.stream.log 2>&1; status=$$?; \
	    cat $(WL_BUILD)/$*.stream.log; test $$status -eq 0 || { rm -f $@; exit 1; }

# --------------------------------------------------------------------------
# Replay
# --------------------------------------------------------------------------

# A run passes only with its own PASS line, a zero exit code and no simulator
# error, so a crash, an assertion stop or a time-out is a failure.
$(WL_RUN)/%.result: $(WL_BUILD)/%.stream $(WL_TB_BIN)
	@mkdir -p $(WL_RUN)
	@name=workload_$*_s$(WL_SEED); log=$(WL_RUN)/$*.log; \
	 timeout $(WL_TIMEOUT) $(WL_TB_BIN) +test=workload +stream=$< +limit=$(WL_LIMIT) +seed=$(WL_SEED) +verilator+seed+$(WL_SEED) \
	     +verilator+rand+reset+2 +verilator+error+limit+100 +verilator+coverage+file+$(WL_RUN)/$*.dat > $$log 2>&1; rc=$$?; \
	 line=$$(grep -E '^(PASS|FAIL) ' $$log | head -1); \
	 simerr=$$(grep -m 1 -E '^(\[[0-9]+\] )?%Error' $$log); \
	 if [ $$rc -eq 124 ]; then line="FAIL $$name time-out after $(WL_TIMEOUT) s"; \
	 elif [ -n "$$simerr" ]; then line="FAIL $$name simulator error: $$simerr"; \
	 elif [ $$rc -ne 0 ] || [ -z "$$line" ]; then line="FAIL $$name exit code $$rc without a verdict"; fi; \
	 echo "$$line" > $@

# --------------------------------------------------------------------------
# Model-only replay
# --------------------------------------------------------------------------

WL_REPLAY_BIN  := $(WL_BUILD)/kx_replay
WL_REPLAY_SRCS := $(WL_ROOT)/dv/model/kx_replay.c $(WL_ROOT)/dv/model/kx_model.c $(WL_ROOT)/dv/model/kx_gshare.c

$(WL_REPLAY_BIN): $(WL_REPLAY_SRCS) $(wildcard $(WL_ROOT)/dv/model/*.h)
	@mkdir -p $(dir $@)
	gcc -std=c99 -O2 -Wall -I$(WL_ROOT)/dv/model $(WL_REPLAY_SRCS) -o $@

# The same streams through the reference model and gshare without the
# design, with every block committed eight blocks after its prediction
model-replay: $(WL_STREAMS) $(WL_REPLAY_BIN)
	@for k in $(WL_KERNELS); do $(WL_REPLAY_BIN) $$k $(WL_BUILD)/$$k.stream -sites || exit 1; done
