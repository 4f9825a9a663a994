tm_fwd_chk.sv
