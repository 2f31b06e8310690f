# ============================================================================
# M30.eqy : entry segment satisfied tie against the original
# ============================================================================

[gold]
read_slang -D SCW_Z=4 -D SCW_N_PROC=1 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_entry_if.sv gold/scw_exit_if.sv gold/scw_event_if.sv gold/scw_ram_1r1w.sv gold/scw_wmem_seg.sv gold/scw_wmem.sv gold/wmem_top.sv --top wmem_top
prep -top wmem_top
memory_map
opt -fast

[gate]
read_slang -D SCW_Z=4 -D SCW_N_PROC=1 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_entry_if.sv gold/scw_exit_if.sv gold/scw_event_if.sv gold/scw_ram_1r1w.sv gold/scw_wmem_seg.sv gate/scw_wmem.sv gold/wmem_top.sv --top wmem_top
prep -top wmem_top
memory_map
opt -fast

[strategy sat]
use sat
depth 5

# Entry segment satisfied input, tied in the mutant and never read
[match wmem_top]
gold-nomatch u_wmem.seg_sat
gate-nomatch u_wmem.seg_sat
gold-nomatch u_wmem.g_seg?0?.u_seg.sat
gate-nomatch u_wmem.g_seg?0?.u_seg.sat
