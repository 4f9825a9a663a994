[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I. tm_ram_sp.v tm_dup_arb.v tm_dup_entry.v tm_dup_stash.v tm_dup_track.v tm_dup_table.v dup_lookup_prop.sv --top dup_lookup_prop
prep -top dup_lookup_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/include/tm_dup_hash.vh
rtl/common/tm_ram_sp.v
rtl/decide/tm_dup_arb.v
rtl/decide/tm_dup_entry.v
rtl/decide/tm_dup_stash.v
rtl/decide/tm_dup_track.v
rtl/decide/tm_dup_table.v
dv/formal/dup_lookup_prop.sv
