common/tm_ram_sp.v
common/tm_ram_1r1w.v
switch/tm_buffer.v
switch/tm_head_fifo.v
switch/tm_cell_writer.v
switch/tm_admit.v
switch/tm_admit_hold.v
switch/tm_admit_release.v
switch/tm_admit_stream.v
switch/tm_queue.v
switch/tm_frame_store.v
switch/tm_seq_unit.v
switch/tm_rec_match.v
switch/tm_egress_class.v
switch/tm_egress_relq.v
switch/tm_egress_tc.v
switch/tm_egress.v
switch/tm_tc_table.v
switch/tm_switch.v
