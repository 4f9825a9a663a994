tm_switch_chk.sv
tm_buffer_chk.sv
tm_head_fifo_chk.sv
tm_egress_chk.sv
tm_cell_owner_chk.sv
tm_queue_chk.sv
tm_tc_table_chk.sv
