# Read after the model's own makefile by the Verilator test builds.

# Verilator inlines every task that an initial block calls into that block's
# coroutine, which cannot be split into smaller functions. In tb_top it is
# one function of over 100,000 lines, whose compile at -O1 outlasted the rest
# of the model. Large files that hold such a coroutine are compiled without
# optimisation and without the precompiled header, which was built for the
# other optimisation level.
INITIAL_BLOCK_OBJS := $(shell for source in $(VM_CLASSES_FAST:%=%.cpp); do \
  [ -f $$source ] && [ $$(wc -c < $$source) -gt $(INITIAL_BLOCK_MIN_BYTES) ] && \
  grep -q '^VlCoroutine .*___eval_initial__' $$source && echo $${source%.cpp}.o; \
done)

$(INITIAL_BLOCK_OBJS): %.o: %.cpp
	$(OBJCACHE) $(CXX) $(INITIAL_BLOCK_OPT) $(CXXFLAGS) $(CPPFLAGS) -c -o $@ $<
