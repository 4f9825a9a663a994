tm_hsr_engine_chk.sv
tm_mac_rx_chk.sv
tm_mac_tx_chk.sv
tm_parser_chk.sv
tm_dup_table_chk.sv
tm_dup_once_chk.sv
tm_fwd_chk.sv
tm_switch_chk.sv
tm_buffer_chk.sv
tm_head_fifo_chk.sv
tm_egress_chk.sv
tm_cell_owner_chk.sv
tm_queue_chk.sv
tm_tc_table_chk.sv
tm_frame_edit_chk.sv
tm_tc_edit_chk.sv
tm_pdelay_chk.sv
tm_phc_chk.sv
tm_servo_chk.sv
tm_supervision_chk.sv
tm_axis_rx_chk.sv
tm_axis_tx_chk.sv
tm_host_regs_chk.sv
tm_host_counters_chk.sv
