tm_pdelay_chk.sv
