# =============================================================================
# vlt_build.mk : compile levels of the Verilator models of the test runner
# =============================================================================

OPT_FAST := -O1

# Verilator inlines each testbench task at every call, so a test body becomes
# one coroutine in one file: 31 MB for the top level with the core test files
# (MCC_TB_CORE), 39 MB for the descriptor cache's unit testbench and 46 MB for
# the chipkill codec's. Files above 16 MiB are compiled at -O0, because that
# one compile is the longest step of a build even so: at -O1 the top level's
# took over 28 minutes of CPU, and at the default level the descriptor
# cache's took 26 minutes against under 2 at -O0, with 3.4 GB at its peak.
# The test bodies run once per row, so -O0 costs the rows little time. find
# rounds a size up to whole MiB before it compares. The precompiled header is
# built at -O1 and cannot serve them. Every model of the test runner is
# compiled with this file.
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
