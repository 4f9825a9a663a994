[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I. tm_tc_table.v tc_table_prop.sv --top tc_table_prop
prep -top tc_table_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/switch/tm_tc_table.v
dv/formal/tc_table_prop.sv
