# ============================================================================
# pnr.mk : Kalix-UC unit layouts and gate-level targets
# ============================================================================

FLOW_HOME     ?= /opt/orfs/flow
UC_PNR_DIR    ?= build/uc_pnr
UC_PNR_CORES  ?= $(shell nproc 2> /dev/null || echo 2)

# Units in run order: the macro unit first, kx_uc_tag, the largest, last.
# UC_PNR_UNITS may name a few of them for a partial run.
UC_PNR_ALL    := ram inval regs lookup install rsp fill tag
UC_PNR_UNITS  ?= $(UC_PNR_ALL)

UC_PNR_ROOT   := $(CURDIR)
UC_PNR_WORK   := $(abspath $(UC_PNR_DIR))
UC_PNR_CONFIG := $(UC_PNR_ROOT)/syn/uc/config.mk
UC_PNR_SCRIPT := $(UC_PNR_ROOT)/syn/uc/kx_uc_pnr_report.tcl

# Flow of one unit, named by $(1)
uc_pnr_flow = $(MAKE) --no-print-directory -C $(UC_PNR_WORK) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(UC_PNR_CONFIG) KX_ROOT=$(UC_PNR_ROOT) KX_UC_UNIT=$(1) \
              FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(UC_PNR_WORK) NUM_CORES=$(UC_PNR_CORES) TMPDIR=/tmp
uc_pnr_results = $(UC_PNR_WORK)/results/asap7/kx_uc_$(1)/base

# Report of one unit at stage $(2) (size, place or final), which fails
# without its PASS line
uc_pnr_report = KX_UC_REPORT_STAGE=$(2) $(call uc_pnr_flow,$(1)) run RUN_SCRIPT=$(UC_PNR_SCRIPT) \
                RUN_LOG_NAME_STEM=kx_uc_report_$(2) > $(UC_PNR_WORK)/report_$(1)_$(2).log 2>&1; \
                grep -E '^(PASS|FAIL|NOTE|  )' $(UC_PNR_WORK)/report_$(1)_$(2).log | sed "s/^/$(1): /"; \
                grep -q '^PASS ' $(UC_PNR_WORK)/report_$(1)_$(2).log

.PHONY: pnr-uc pnr-uc-synth pnr-uc-place pnr-uc-report pnr-uc-clean gl-uc

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# Every unit is synthesized and its size checked before any long step
# starts. The units are then laid out one after another, and each goes on
# after a failure of another, so one run reports them all.
pnr-uc: pnr-uc-synth
	@status=0; \
	for unit in $(UC_PNR_UNITS); do \
	  $(call uc_pnr_flow,$${unit}) finish > $(UC_PNR_WORK)/flow_$${unit}.log 2>&1 || \
	    { echo "FAIL $${unit} flow, see $(UC_PNR_WORK)/flow_$${unit}.log"; status=1; continue; }; \
	done; \
	$(MAKE) --no-print-directory pnr-uc-report || status=1; \
	exit $$status

pnr-uc-synth:
	@mkdir -p $(UC_PNR_WORK)
	@status=0; \
	for unit in $(UC_PNR_UNITS); do \
	  $(call uc_pnr_flow,$${unit}) synth > $(UC_PNR_WORK)/synth_$${unit}.log 2>&1 || \
	    { echo "FAIL $${unit} synthesis, see $(UC_PNR_WORK)/synth_$${unit}.log"; status=1; continue; }; \
	  $(call uc_pnr_report,$${unit},size) || status=1; \
	done; \
	exit $$status

# Short check of the configuration: floorplan, macro placement and global
# placement of every unit, with no clock tree and no routing
pnr-uc-place: pnr-uc-synth
	@status=0; \
	for unit in $(UC_PNR_UNITS); do \
	  $(call uc_pnr_flow,$${unit}) $(call uc_pnr_results,$${unit})/3_3_place_gp.odb \
	    > $(UC_PNR_WORK)/place_$${unit}.log 2>&1 || \
	    { echo "FAIL $${unit} placement, see $(UC_PNR_WORK)/place_$${unit}.log"; status=1; continue; }; \
	  $(call uc_pnr_report,$${unit},place) || status=1; \
	done; \
	exit $$status

pnr-uc-report:
	@mkdir -p $(UC_PNR_WORK)
	@status=0; \
	for unit in $(UC_PNR_UNITS); do \
	  $(call uc_pnr_report,$${unit},final) || status=1; \
	done; \
	exit $$status

pnr-uc-clean:
	rm -rf $(UC_PNR_WORK)

# ----------------------------------------------------------------------------
# Gate-level checks
# ----------------------------------------------------------------------------
# The routed netlists are used when every unit has one, and the synthesized
# netlists at the layout size until then.
UC_PNR_FINAL_V := $(foreach unit,$(UC_PNR_ALL),$(call uc_pnr_results,$(unit))/6_final.v)

gl-uc:
	@if [ -n "$(strip $(foreach file,$(UC_PNR_FINAL_V),$(if $(wildcard $(file)),,missing)))" ]; then \
	  echo "NOTE gl_uc no layout of every unit, so the synthesized netlists are checked"; \
	  $(MAKE) --no-print-directory pnr-uc-synth UC_PNR_UNITS="$(UC_PNR_ALL)" || exit 1; \
	  stage=synth; \
	else \
	  echo "NOTE gl_uc the routed netlists are checked"; \
	  stage=final; \
	fi; \
	$(MAKE) --no-print-directory -f dv/uc/gl/gl.mk gl-uc-all UC_GL_STAGE=$$stage UC_GL_PNR=$(UC_PNR_WORK)
