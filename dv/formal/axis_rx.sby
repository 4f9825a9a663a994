[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang --single-unit -I. tm_axis_rx.v axis_rx_prop.sv --top axis_rx_prop
prep -top axis_rx_prop

[files]
rtl/include/tm_defs.vh
rtl/host/tm_axis_rx.v
dv/formal/axis_rx_prop.sv
