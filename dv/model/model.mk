# ==========================================================================
# model.mk : reference model sources and self-test
# ==========================================================================

KX_MODEL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
KX_MODEL_ROOT  := $(abspath $(KX_MODEL_DIR)/../..)
KX_MODEL_BUILD := $(KX_MODEL_ROOT)/build/model

KX_MODEL_SRCS  := $(KX_MODEL_ROOT)/dv/model/kx_model.c \
                  $(KX_MODEL_ROOT)/dv/model/kx_gshare.c
KX_MODEL_HDRS  := $(KX_MODEL_ROOT)/dv/model/kx_model.h \
                  $(KX_MODEL_ROOT)/dv/model/kx_gshare.h

KX_MODEL_CC     ?= gcc
KX_MODEL_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -Werror

# --------------------------------------------------------------------------
# Self-test
# --------------------------------------------------------------------------

.PHONY: test model-test

test: model-test

model-test: $(KX_MODEL_BUILD)/test_model
	$(KX_MODEL_BUILD)/test_model

$(KX_MODEL_BUILD)/test_model: $(KX_MODEL_ROOT)/dv/model/test_model.c \
                              $(KX_MODEL_SRCS) $(KX_MODEL_HDRS)
	mkdir -p $(KX_MODEL_BUILD)
	$(KX_MODEL_CC) $(KX_MODEL_CFLAGS) -o $@ \
	    $(KX_MODEL_ROOT)/dv/model/test_model.c $(KX_MODEL_SRCS)
