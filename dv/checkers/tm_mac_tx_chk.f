tm_mac_tx_chk.sv
