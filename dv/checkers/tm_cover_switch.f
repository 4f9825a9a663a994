tm_cover_switch.sv
tm_cover_egress.sv
tm_cover_cell_writer.sv
tm_cover_tc_table.sv
tm_cover_egress_tc.sv
