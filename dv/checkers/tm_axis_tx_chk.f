tm_axis_tx_chk.sv
