tm_cover_pdelay.sv
