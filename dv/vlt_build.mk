# =============================================================================
# vlt_build.mk : compile levels of the top-level Verilator models
# =============================================================================

OPT_FAST := -O1

# Verilator inlines each testbench task at every call, so the top-level test
# body becomes one coroutine of over 460,000 lines, in a file of 31 MB with
# the core test files (MCC_TB_CORE). Files above 16 MiB are compiled at -O0,
# because that one compile is the longest step of the build even so: at -O1
# the 31 MB file took over 28 minutes of CPU. find rounds a size up to whole
# MiB before it compares. The precompiled header is built at -O1 and cannot
# serve them.
LARGE_OBJECTS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +16M))

$(LARGE_OBJECTS): OPT_FAST := -O0
$(LARGE_OBJECTS): VK_PCH_I_FAST :=

# Test-body lock
# The compile of a test-body file takes the most memory of any step of the
# test run. When the test runner names a lock file, the models of its run
# share it, so that no two of those compiles run at the same time.
TEST_BODY_LOCK ?=

ifneq ($(TEST_BODY_LOCK),)
$(LARGE_OBJECTS): private OBJCACHE := flock $(TEST_BODY_LOCK)
endif
