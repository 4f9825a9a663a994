[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I. tm_ram_sp.v tm_sup_table.v node_table_prop.sv --top node_table_prop
prep -top node_table_prop
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/common/tm_ram_sp.v
rtl/sup/tm_sup_table.v
dv/formal/node_table_prop.sv
