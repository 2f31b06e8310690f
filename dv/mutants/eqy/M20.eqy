# ============================================================================
# M20.eqy : minimum tree row loop bound against the original
# ============================================================================

[gold]
read_slang -D SCW_Z=8 --unroll-limit=10000000 -G PROC_INDEX=1 gold/scw_pkg.sv gold/scw_cnp.sv --top scw_cnp
prep -top scw_cnp
memory_map
opt -fast

[gate]
read_slang -D SCW_Z=8 --unroll-limit=10000000 -G PROC_INDEX=1 gold/scw_pkg.sv gate/scw_cnp.sv --top scw_cnp
prep -top scw_cnp
memory_map
opt -fast

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 5
