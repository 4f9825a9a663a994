[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang --single-unit -I. egress_local_prop.sv tm_ram_sp.v tm_queue.v tm_rec_match.v tm_egress_class.v tm_egress_relq.v tm_tc_table.v tm_egress_tc.v tm_egress.v --top egress_local_prop
prep -top egress_local_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/common/tm_ram_sp.v
rtl/switch/tm_queue.v
rtl/switch/tm_rec_match.v
rtl/switch/tm_egress_class.v
rtl/switch/tm_egress_relq.v
rtl/switch/tm_tc_table.v
rtl/switch/tm_egress_tc.v
rtl/switch/tm_egress.v
dv/formal/egress_local_prop.sv
