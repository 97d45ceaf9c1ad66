# gold is the tree as it is, linked as gold/ into the mutant's copy, and gate
# is the copy with the row applied

[gold]
read_slang --unroll-limit 1000000 gold/rtl/pd_pkg.sv gold/rtl/pd_trig_pkg.sv gold/rtl/pd_trig_table.sv --top pd_trig_table
prep -top pd_trig_table
memory_map
opt_clean

[gate]
read_slang --unroll-limit 1000000 rtl/pd_pkg.sv rtl/pd_trig_pkg.sv rtl/pd_trig_table.sv --top pd_trig_table
prep -top pd_trig_table
memory_map
opt_clean

# One partition for each module. The default split cuts at every matched
# net and leaves tens of thousands of partitions.
[collect *]
group *

[strategy sat]
use sat
depth 5
