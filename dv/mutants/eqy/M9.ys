# ============================================================================
# M9.ys : output sign loop bound against the original
# ============================================================================

# Original
read_slang -D SCW_Z=16 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_cfg_if.sv gold/scw_rxword_if.sv gold/scw_rxctl_if.sv gold/scw_event_if.sv gold/scw_rxalign_prbs.sv gold/scw_rxalign_search.sv gold/scw_rxalign.sv gold/rxalign_top.sv --top rxalign_top
prep -flatten -top rxalign_top
memory_map
opt -fast
setundef -undriven -zero
rename rxalign_top gold
design -stash gold

# Mutant
read_slang -D SCW_Z=16 --unroll-limit=10000000 gold/scw_pkg.sv gold/scw_cfg_if.sv gold/scw_rxword_if.sv gold/scw_rxctl_if.sv gold/scw_event_if.sv gold/scw_rxalign_prbs.sv gold/scw_rxalign_search.sv gate/scw_rxalign.sv gold/rxalign_top.sv --top rxalign_top
prep -flatten -top rxalign_top
memory_map
opt -fast
setundef -undriven -zero
rename rxalign_top gate
design -stash gate

# Matched names, merged structure, then induction
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
