[tasks]
ring
stream
ring_meta
stream_meta

[options]
ring: mode prove
stream: mode prove
ring_meta: mode bmc
stream_meta: mode bmc
ring: depth 4
stream: depth 4
ring_meta: depth 14
stream_meta: depth 14

[engines]
smtbmc yices

[script]
ring: read_slang --single-unit -I. -G BYPASS=1 -G META=0 tm_head_fifo.v head_fifo_prop.sv --top head_fifo_prop
stream: read_slang --single-unit -I. -G BYPASS=0 -G META=0 tm_head_fifo.v head_fifo_prop.sv --top head_fifo_prop
ring_meta: read_slang --single-unit -I. -G BYPASS=1 -G META=1 tm_head_fifo.v head_fifo_prop.sv --top head_fifo_prop
stream_meta: read_slang --single-unit -I. -G BYPASS=0 -G META=1 tm_head_fifo.v head_fifo_prop.sv --top head_fifo_prop
prep -top head_fifo_prop

[files]
rtl/include/tm_defs.vh
rtl/switch/tm_head_fifo.v
dv/formal/head_fifo_prop.sv
