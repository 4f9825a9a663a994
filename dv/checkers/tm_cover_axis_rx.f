tm_cover_axis_rx.sv
