# ============================================================================
# M9.eqy : output sign loop bound against the original
# ============================================================================

[gold]
read_slang -D SCW_Z=16 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_cfg_if.sv gold/scw_rxword_if.sv gold/scw_rxctl_if.sv gold/scw_event_if.sv gold/scw_rxalign_prbs.sv gold/scw_rxalign_search.sv gold/scw_rxalign.sv gold/rxalign_top.sv --top rxalign_top
prep -top rxalign_top
memory_map
opt -fast

[gate]
read_slang -D SCW_Z=16 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_cfg_if.sv gold/scw_rxword_if.sv gold/scw_rxctl_if.sv gold/scw_event_if.sv gold/scw_rxalign_prbs.sv gold/scw_rxalign_search.sv gate/scw_rxalign.sv gold/rxalign_top.sv --top rxalign_top
prep -top rxalign_top
memory_map
opt -fast

[strategy sat]
use sat
depth 5
