host/tm_axis_tx.v
