# =============================================================================
# vlt_build.mk : compile levels of the top-level Verilator models
# =============================================================================

OPT_FAST := -O1

# Verilator inlines each testbench task at every call, so the top-level test
# body becomes one function of over half a million lines in a file of more
# than 38 MB. Files above 30 MB are compiled at -O0, because that one compile
# is the longest step of the build even so. The precompiled header is built
# at -O1 and cannot serve them.
LARGE_OBJECTS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +30M))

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
