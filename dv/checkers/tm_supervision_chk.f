tm_supervision_chk.sv
