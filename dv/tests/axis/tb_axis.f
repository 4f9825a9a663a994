../../../rtl/host/tm_axis_rx.v
../../../rtl/host/tm_axis_tx.v
tb_axis.v
