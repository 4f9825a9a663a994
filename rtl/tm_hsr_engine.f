common/tm_ram_sp.v
common/tm_ram_1r1w.v
common/tm_sync_2ff.v
common/tm_common.v
phc/tm_phc_capture.v
phc/tm_phc.v
mac/tm_mac_rx.v
mac/tm_mac_tx.v
decide/tm_parser.v
decide/tm_dup_arb.v
decide/tm_dup_track.v
decide/tm_dup_stash.v
decide/tm_dup_entry.v
decide/tm_dup_table.v
decide/tm_fwd_ring.v
decide/tm_fwd_il.v
decide/tm_fwd_host.v
decide/tm_fwd_seq.v
decide/tm_fwd_settle.v
decide/tm_fwd.v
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
edit/tm_frame_edit_cut.v
edit/tm_frame_edit_tag.v
edit/tm_frame_edit_rct.v
edit/tm_frame_edit.v
edit/tm_tc_edit.v
pdelay/tm_pdelay_rx.v
pdelay/tm_pdelay_resp.v
pdelay/tm_pdelay_init.v
pdelay/tm_pdelay_div.v
pdelay/tm_pdelay_mul.v
pdelay/tm_pdelay_math.v
pdelay/tm_pdelay_tx.v
pdelay/tm_pdelay.v
host/tm_axis_rx.v
host/tm_axis_tx.v
host/tm_host_counters.v
host/tm_host_ts_fifo.v
host/tm_host_cfg_regs.v
host/tm_host_ptp_regs.v
host/tm_host_regs.v
servo/tm_servo_add.v
servo/tm_servo_rx.v
servo/tm_servo_sample.v
servo/tm_servo_round.v
servo/tm_servo_vote.v
servo/tm_servo_mul.v
servo/tm_servo_pi.v
servo/tm_servo_state.v
servo/tm_servo_regs.v
servo/tm_servo.v
sup/tm_sup_pulse.v
sup/tm_sup_regs.v
sup/tm_sup_rx.v
sup/tm_sup_table.v
sup/tm_sup_tx.v
sup/tm_supervision.v
sup/tm_host_mux.v
top/tm_ring_port.v
top/tm_hsr_engine.v
