# Read after the model's own makefile by the Verilator test builds.

# Verilator inlines every task that an initial block calls into that block's
# coroutine, which cannot be split into smaller functions. In tb_top it is
# one function of over 100,000 lines, whose compile at -O1 outlasted the rest
# of the model. Files that hold such a coroutine of more than
# INITIAL_BLOCK_MIN_LINES lines are compiled at INITIAL_BLOCK_OPT, and
# without the precompiled header, which was built for the other level.
# Neither Verilator's code nor the testbench throws, so the exception tables
# are left out too. That took tb_top's coroutine, the last object of its
# build, from 240 to 193 CPU seconds.
INITIAL_BLOCK_MIN_LINES ?= 20000
INITIAL_BLOCK_OPT       ?= -O0 -fno-exceptions

INITIAL_BLOCK_OBJS := $(shell awk -v limit=$(INITIAL_BLOCK_MIN_LINES) ' \
  FNR == 1 { start = 0 } \
  /^VlCoroutine .*___eval_initial__/ { start = FNR } \
  /^}/ && start { if (FNR - start > limit) { sub(/\.cpp$$/, ".o", FILENAME); print FILENAME; nextfile } start = 0 }' \
  $(wildcard $(VM_CLASSES_FAST:%=%.cpp)))

$(INITIAL_BLOCK_OBJS): %.o: %.cpp
	$(OBJCACHE) $(CXX) $(INITIAL_BLOCK_OPT) $(CXXFLAGS) $(CPPFLAGS) -c -o $@ $<
