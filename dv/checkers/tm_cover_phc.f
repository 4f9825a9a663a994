tm_cover_phc.sv
