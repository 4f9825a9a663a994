tm_phc_chk.sv
