tm_cover_dup_table.sv
