[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --single-unit -I. tm_tc_edit.v tc_edit_prop.sv --top tc_edit_prop
prep -top tc_edit_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/edit/tm_tc_edit.v
dv/formal/tc_edit_prop.sv
