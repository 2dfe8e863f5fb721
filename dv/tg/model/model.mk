# ==========================================================================
# model.mk : Kalix-TG reference model sources and self-test
# ==========================================================================

TG_MODEL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TG_MODEL_ROOT  := $(abspath $(TG_MODEL_DIR)/../../..)
TG_MODEL_BUILD := $(TG_MODEL_ROOT)/build/tg_model

TG_MODEL_SRCS  := $(TG_MODEL_ROOT)/dv/tg/model/kx_tg_model.c
TG_MODEL_HDRS  := $(TG_MODEL_ROOT)/dv/tg/model/kx_tg_model.h

TG_MODEL_CC     ?= gcc
TG_MODEL_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -Werror

# --------------------------------------------------------------------------
# Self-test
# --------------------------------------------------------------------------

.PHONY: test tg-model-test

test: tg-model-test

# The results file holds one PASS or FAIL line per self-test group, and a
# FAIL line of its own when the self-test does not build or run.
tg-model-test:
	@mkdir -p $(TG_MODEL_BUILD)
	@if $(TG_MODEL_CC) $(TG_MODEL_CFLAGS) -o $(TG_MODEL_BUILD)/test_kx_tg_model \
	      $(TG_MODEL_ROOT)/dv/tg/model/test_kx_tg_model.c $(TG_MODEL_SRCS) \
	      > $(TG_MODEL_BUILD)/build.log 2>&1; then \
	   $(TG_MODEL_BUILD)/test_kx_tg_model > $(TG_MODEL_BUILD)/results.txt 2> $(TG_MODEL_BUILD)/run.log || \
	     grep -q '^FAIL ' $(TG_MODEL_BUILD)/results.txt || echo "FAIL tg_model_selftest exit code" >> $(TG_MODEL_BUILD)/results.txt; \
	 else echo "FAIL tg_model_selftest build, see $(TG_MODEL_BUILD)/build.log" > $(TG_MODEL_BUILD)/results.txt; fi
	@cat $(TG_MODEL_BUILD)/results.txt
	@! grep -q '^FAIL ' $(TG_MODEL_BUILD)/results.txt
