[tasks]
il
host

[options]
mode prove

[engines]
smtbmc yices

[script]
il: read_slang --single-unit -I. -G HOST=0 tm_axis_tx.v axis_tx_prop.sv --top axis_tx_prop
host: read_slang --single-unit -I. -G HOST=1 tm_axis_tx.v axis_tx_prop.sv --top axis_tx_prop
prep -top axis_tx_prop

[files]
rtl/include/tm_defs.vh
rtl/host/tm_axis_tx.v
dv/formal/axis_tx_prop.sv
