# ==============================================================================
# sequences.mk : optimization of the generated test sequence files
# ==============================================================================

# Read by the generated makefile of a top-level bench, in its object folder,
# after the C++ has been written. OPT_FAST comes from the command line, so
# the file's own value needs override.
#
# The simulator inlines every task that the test sequences call, so the
# initial blocks of the testbench become a few coroutines of up to tens of
# megabytes. At -O1 the largest one took longer to compile than the rest of
# the build on all cores together. These files hold nothing else, and their
# code runs a few thousand times a test, so they are compiled at the level of
# the code that runs once. A file that also holds evaluation code keeps
# OPT_FAST.
SEQUENCE_SOURCES := $(shell awk '/^[A-Za-z].*[(].*[)] \{$$/ { \
                      if ($$0 ~ /^VlCoroutine [A-Za-z0-9_]+___eval_initial__TOP__Vtiming/) \
                        sequence[FILENAME] = 1; else other[FILENAME] = 1 } \
                      END { for (file in sequence) if (!(file in other)) print file }' \
                      $(filter-out %__Slow.cpp,$(wildcard $(VM_PREFIX)*.cpp)))
SEQUENCE_OBJS    := $(SEQUENCE_SOURCES:.cpp=.o)

$(SEQUENCE_OBJS): override private OPT_FAST := $(OPT_SLOW)
$(SEQUENCE_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(SEQUENCE_OBJS): $(VK_PCH_H).slow.gch
