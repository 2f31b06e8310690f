# ============================================================================
# M30.ys : entry segment satisfied tie against the original
# ============================================================================

# Original
read_slang -D SCW_Z=4 -D SCW_N_PROC=1 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_entry_if.sv gold/scw_exit_if.sv gold/scw_event_if.sv gold/scw_ram_1r1w.sv gold/scw_wmem_seg.sv gold/scw_wmem.sv gold/wmem_top.sv --top wmem_top
prep -flatten -top wmem_top
memory_map
opt -fast
setundef -undriven -zero
rename wmem_top gold
design -stash gold

# Mutant
read_slang -D SCW_Z=4 -D SCW_N_PROC=1 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_entry_if.sv gold/scw_exit_if.sv gold/scw_event_if.sv gold/scw_ram_1r1w.sv gold/scw_wmem_seg.sv gate/scw_wmem.sv gold/wmem_top.sv --top wmem_top
prep -flatten -top wmem_top
memory_map
opt -fast
setundef -undriven -zero
rename wmem_top gate
design -stash gate

# Matched names, merged structure, then induction
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist M30.nomatch gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
