mac/tm_mac_rx.v
