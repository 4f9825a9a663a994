host/tm_axis_rx.v
