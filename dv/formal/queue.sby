[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I. queue_prop.sv tm_ram_sp.v tm_queue.v --top queue_prop
prep -top queue_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/common/tm_ram_sp.v
rtl/switch/tm_queue.v
dv/formal/queue_prop.sv
