tm_mac_rx_chk.sv
