# gold is the tree as it is, linked as gold/ into the mutant's copy, and gate
# is the copy with the row applied. The leaves are checked inside the merger,
# which sets their parameters for the default build.

[gold]
read_slang --unroll-limit 1000000 gold/rtl/pd_pkg.sv gold/rtl/pd_fifo.sv gold/rtl/pd_merge_pair.sv gold/rtl/pd_merge_buffer.sv gold/rtl/pd_merge_leaf.sv gold/rtl/pd_merge_node.sv gold/rtl/pd_merger.sv --top pd_merger
prep -top pd_merger
memory_map
opt_clean

[gate]
read_slang --unroll-limit 1000000 rtl/pd_pkg.sv rtl/pd_fifo.sv rtl/pd_merge_pair.sv rtl/pd_merge_buffer.sv rtl/pd_merge_leaf.sv rtl/pd_merge_node.sv rtl/pd_merger.sv --top pd_merger
prep -top pd_merger
memory_map
opt_clean

[strategy sat]
use sat
depth 5
