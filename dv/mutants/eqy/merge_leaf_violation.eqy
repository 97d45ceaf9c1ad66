# gold is the tree as it is, linked as gold/ into the mutant's copy, and gate
# is the copy with the row applied. The leaf takes the parameters that
# pd_merger gives its violation leaf in the default build.

[gold]
read_slang --unroll-limit 1000000 -G InWidth=2 -G Width=2 -G Depth=4 gold/rtl/pd_pkg.sv gold/rtl/pd_merge_leaf.sv gold/dv/mutants/eqy/pd_merge_leaf_default.sv --top pd_merge_leaf_default
prep -top pd_merge_leaf_default
memory_map
opt_clean

[gate]
read_slang --unroll-limit 1000000 -G InWidth=2 -G Width=2 -G Depth=4 rtl/pd_pkg.sv rtl/pd_merge_leaf.sv dv/mutants/eqy/pd_merge_leaf_default.sv --top pd_merge_leaf_default
prep -top pd_merge_leaf_default
memory_map
opt_clean

# One partition for each module. The default split cuts at every matched
# net and leaves tens of thousands of partitions.
[collect *]
group *

[strategy sat]
use sat
depth 5
