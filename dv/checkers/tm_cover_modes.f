tm_cover_modes.sv
