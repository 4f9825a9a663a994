tm_cover_mac_rx.sv
