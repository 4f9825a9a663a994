tm_cover_top.sv
tm_cover_mac_rx.sv
tm_cover_dup_table.sv
tm_cover_switch.sv
tm_cover_egress.sv
tm_cover_cell_writer.sv
tm_cover_host_regs.sv
