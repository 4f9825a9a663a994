[options]
mode bmc
depth 19

[engines]
abc bmc3

[script]
read_slang --single-unit -I. tm_ram_sp.v tm_dup_arb.v tm_dup_entry.v tm_dup_stash.v tm_dup_track.v tm_dup_table.v dup_table_prop.sv --top dup_table_prop
prep -top dup_table_prop
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tm_defs.vh
rtl/include/tm_dup_hash.vh
rtl/common/tm_ram_sp.v
rtl/decide/tm_dup_arb.v
rtl/decide/tm_dup_entry.v
rtl/decide/tm_dup_stash.v
rtl/decide/tm_dup_track.v
rtl/decide/tm_dup_table.v
dv/formal/dup_table_prop.sv
