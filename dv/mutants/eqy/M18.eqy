# ============================================================================
# M18.eqy : inverse high shifter loop bound against the original
# ============================================================================

[gold]
read_slang -D SCW_Z=5 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_perm.sv --top scw_perm
prep -top scw_perm
memory_map
opt -fast
setundef -zero -init

[gate]
read_slang -D SCW_Z=5 --unroll-limit=10000000 gold/scw_pkg.sv gate/scw_perm.sv --top scw_perm
prep -top scw_perm
memory_map
opt -fast
setundef -zero -init

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 5
