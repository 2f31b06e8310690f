# ============================================================================
# M20.eqy : minimum tree row loop bound against the original
# ============================================================================

[gold]
read_slang -D SCW_Z=4 --unroll-limit=10000000 -G PROC_INDEX=1 gold/scw_pkg.sv gold/scw_cnp.sv --top scw_cnp
prep -top scw_cnp
memory_map
opt -fast

[gate]
read_slang -D SCW_Z=4 --unroll-limit=10000000 -G PROC_INDEX=1 gold/scw_pkg.sv gate/scw_cnp.sv --top scw_cnp
prep -top scw_cnp
memory_map
opt -fast

[strategy sat]
use sat
depth 5
