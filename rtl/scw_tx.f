rtl/scw_txfrm_fifo.sv
rtl/scw_txfrm_build.sv
rtl/scw_txfrm_gear.sv
rtl/scw_txfrm_line.sv
rtl/scw_txfrm.sv
rtl/scw_enc_rot.sv
rtl/scw_enc_solve.sv
rtl/scw_enc.sv
