# ============================================================================
# M36.eqy : offset subtraction bound of the lane messages against the original
# ============================================================================

[gold]
read_slang -D SCW_Z=4 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_cnp_msg.sv --top scw_cnp_msg
prep -top scw_cnp_msg
memory_map
opt -fast

[gate]
read_slang -D SCW_Z=4 --unroll-limit=10000000 gold/scw_pkg.sv gate/scw_cnp_msg.sv --top scw_cnp_msg
prep -top scw_cnp_msg
memory_map
opt -fast

[strategy sat]
use sat
depth 5
