tm_cover_supervision.sv
