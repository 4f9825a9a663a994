[options]
mode bmc
depth 76

[engines]
smtbmc yices

[script]
read_slang --single-unit -I. buffer_prop.sv tm_ram_sp.v tm_buffer.v --top buffer_prop
prep -top buffer_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/common/tm_ram_sp.v
rtl/switch/tm_buffer.v
dv/formal/buffer_prop.sv
