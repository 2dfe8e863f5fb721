# ============================================================================
# program.mk : kx_spec test program at the slow optimisation level
# ============================================================================

# Read after the Verilator makefile of the unit build. Verilator inlines every
# test task into one initial coroutine of the bench, which gcc takes minutes to
# optimise for no measurable gain in run time. A file that holds a coroutine
# longer than SPEC_PROGRAM_LINES is therefore compiled like the slow files,
# with the slow precompiled header. The cycle processes stay far below it.
SPEC_PROGRAM_LINES ?= 20000
SPEC_PROGRAM_CPP   := $(shell awk -v limit=$(SPEC_PROGRAM_LINES) \
                        '/^VlCoroutine .*[(].*[)] [{]$$/ { start = FNR } \
                         /^}/ && start { if (FNR - start > limit) print FILENAME; start = 0 }' \
                        $(addsuffix .cpp,$(VM_CLASSES_FAST)) 2> /dev/null | sort -u)
SPEC_PROGRAM_OBJ   := $(SPEC_PROGRAM_CPP:.cpp=.o)

ifneq ($(SPEC_PROGRAM_OBJ),)
$(SPEC_PROGRAM_OBJ): override private OPT_FAST = $(OPT_SLOW)
$(SPEC_PROGRAM_OBJ): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(SPEC_PROGRAM_OBJ): $(VK_PCH_H).slow.gch
endif
