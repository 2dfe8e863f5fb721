# ==========================================================================
# model.mk : Kalix-UC reference model sources and self-test
# ==========================================================================

UC_MODEL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
UC_MODEL_ROOT  := $(abspath $(UC_MODEL_DIR)/../../..)
UC_MODEL_BUILD := $(UC_MODEL_ROOT)/build/uc_model

UC_MODEL_SRCS  := $(UC_MODEL_ROOT)/dv/uc/model/kx_uc_model.c
UC_MODEL_HDRS  := $(UC_MODEL_ROOT)/dv/uc/model/kx_uc_model.h

UC_MODEL_CC     ?= gcc
UC_MODEL_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -Werror

# --------------------------------------------------------------------------
# Self-test
# --------------------------------------------------------------------------

.PHONY: test uc-model-test

test: uc-model-test

# The results file holds one PASS or FAIL line per hand-worked case, and a
# FAIL line of its own when the self-test does not build or run.
uc-model-test:
	@mkdir -p $(UC_MODEL_BUILD)
	@if $(UC_MODEL_CC) $(UC_MODEL_CFLAGS) -o $(UC_MODEL_BUILD)/test_uc_model \
	      $(UC_MODEL_ROOT)/dv/uc/model/test_uc_model.c $(UC_MODEL_SRCS) \
	      > $(UC_MODEL_BUILD)/build.log 2>&1; then \
	   $(UC_MODEL_BUILD)/test_uc_model > $(UC_MODEL_BUILD)/results.txt 2> $(UC_MODEL_BUILD)/run.log || \
	     grep -q '^FAIL ' $(UC_MODEL_BUILD)/results.txt || echo "FAIL uc_model_selftest exit code" >> $(UC_MODEL_BUILD)/results.txt; \
	 else echo "FAIL uc_model_selftest build, see $(UC_MODEL_BUILD)/build.log" > $(UC_MODEL_BUILD)/results.txt; fi
	@cat $(UC_MODEL_BUILD)/results.txt
	@! grep -q '^FAIL ' $(UC_MODEL_BUILD)/results.txt
