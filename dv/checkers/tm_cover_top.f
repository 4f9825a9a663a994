tm_cover_top.sv
tm_cover_mac_rx.sv
tm_cover_dup_table.sv
tm_cover_switch.sv
tm_cover_egress.sv
tm_cover_cell_writer.sv
tm_cover_host_regs.sv
tm_cover_tc_table.sv
tm_cover_egress_tc.sv
tm_cover_tc_edit.sv
tm_cover_pdelay.sv
tm_cover_phc.sv
tm_cover_modes.sv
tm_cover_supervision.sv
tm_cover_servo.sv
tm_cover_axis_rx.sv
