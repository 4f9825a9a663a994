tm_hsr_engine_chk.sv
tm_axis_rx_chk.sv
tm_axis_tx_chk.sv
tm_host_regs_chk.sv
tm_host_counters_chk.sv
