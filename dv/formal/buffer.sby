[tasks]
writers
one_writer

[options]
mode bmc
writers: depth 76
one_writer: depth 81

[engines]
smtbmc yices

[script]
writers: read_slang --single-unit -I. buffer_prop.sv tm_ram_sp.v tm_buffer.v --top buffer_prop
one_writer: read_slang --single-unit -I. -D BUFFER_ONE_WRITER buffer_prop.sv tm_ram_sp.v tm_buffer.v --top buffer_prop
prep -top buffer_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/common/tm_ram_sp.v
rtl/switch/tm_buffer.v
dv/formal/buffer_prop.sv
