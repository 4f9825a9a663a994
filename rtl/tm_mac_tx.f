mac/tm_mac_tx.v
