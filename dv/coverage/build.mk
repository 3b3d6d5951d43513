# Read after the simulator's own makefile by the coverage builds.
# Verilator inlines every task that a test calls into the test's process, so a generated file can
# hold a function of tens of thousands of lines. GCC needs minutes to optimize one, so files over
# 3 MB are compiled without optimization and without the precompiled header, which was built for
# the optimized flags. The design's evaluation code stays at OPT_FAST. The benches give each test
# a process of its own, which keeps every such function to one test.
LARGE_OBJECTS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' \
  -size +3M -printf '%s %f\n' | sort -nr | cut -d ' ' -f 2))

# Files that hold only test processes (an initial block's coroutine and none of the design's
# evaluation functions) are compiled the same way, because their code is inlined tasks that run
# once. This took about 180 CPU seconds off the two planner builds. Should Verilator name these
# functions otherwise, the list is empty and those files are optimized as before.
TEST_ENTRY := ^VlCoroutine Vsim___024root___eval_initial__TOP__Vtiming
DESIGN_EVAL := ^[A-Za-z].* Vsim___024root___((act|nba|ico|stl|timing)_|eval_(triggers|body|phase|settle|static|final|debug|sample))
TEST_OBJECTS := $(patsubst %.cpp,%.o,$(shell grep -l '$(TEST_ENTRY)' $$(ls *.cpp | grep -v __Slow) \
  2>/dev/null | xargs -r grep -L -E '$(DESIGN_EVAL)'))

$(LARGE_OBJECTS) $(TEST_OBJECTS): private override OPT_FAST := -O0
$(LARGE_OBJECTS) $(TEST_OBJECTS): private override VK_PCH_I_FAST :=

# Files over 40 MB (the test functions of the budget bench and of the decoder's top bench) take
# 6 GB or more each to compile, and two of them side by side were once killed for memory on a
# shared machine. So they compile one at a time, under the lock file that run.sh names.
HUGE_OBJECTS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' \
  -size +40M -printf '%f\n'))

ifneq ($(HUGE_OBJECT_LOCK),)
$(HUGE_OBJECTS): private override OBJCACHE := flock $(HUGE_OBJECT_LOCK)
endif

# Named ahead of the model on the command line, so that the largest files start compiling first
large-objects: $(LARGE_OBJECTS)
.PHONY: large-objects
