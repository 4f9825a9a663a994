common/tm_ram_sp.v
decide/tm_dup_arb.v
decide/tm_dup_track.v
decide/tm_dup_stash.v
decide/tm_dup_entry.v
decide/tm_dup_table.v
