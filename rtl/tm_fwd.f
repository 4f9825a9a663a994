decide/tm_fwd_ring.v
decide/tm_fwd_il.v
decide/tm_fwd_host.v
decide/tm_fwd_seq.v
decide/tm_fwd_settle.v
decide/tm_fwd.v
