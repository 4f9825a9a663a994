tm_axis_rx_chk.sv
