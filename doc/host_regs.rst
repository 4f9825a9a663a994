.. =============================================================================
.. host_regs.rst : host register block datasheet
.. =============================================================================

##########################
Host register block
##########################

1. Design
=========

``tm_host_regs`` is the AXI4-Lite slave of the block. It holds the
configuration registers of the interface specification, section 4, drives
them to the units as packed configuration buses, and contains the interrupt
logic, the identity, status and ``BUF_FREE`` registers and four sub-blocks,
which are listed below.

========================  ============================================================
Sub-block                 Contents
========================  ============================================================
``tm_host_cfg_regs``      ``CTRL``, own address, ``MAX_LEN``, aging, special classes,
                          host addresses, class maps, queues and PHY latencies
``tm_host_ptp_regs``      PHC access, clock state, PPS, clock identity, ``PTP_CFG``,
                          capture read ports, transparent clock, ``ASYM`` and peer
                          delay of both ring ports
``tm_host_counters``      the 48-bit counters in two RAM banks
``tm_host_ts_fifo``       the transmit timestamp FIFO
========================  ============================================================

Both register sub-blocks decode the write that the slave issues, in the
cycle it takes effect, and return read data combinationally for the address
of the read stage together with a hit flag. The slave selects their data
when no register of its own matches. The register map, reset
values and access types are those of the interface specification and of the
C header ``sw/include/tm_hsr_regs.h``, which the host register tests compare
against the register model.

2. AXI4-Lite channels
=====================

The write address and write data are each taken into a holding register.
The write takes effect in the cycle after both are held, provided the write
response slot is free, and the response follows one cycle later. A read is
issued from its holding register when no other read is in flight, and its
data is selected from the registers two cycles later, so a read issued in the
same cycle as a write, or later, returns the written value. The latencies at
the pins are listed below.

==============================================  ======================
Event                                           Cycles after handshake
==============================================  ======================
register updated (AW and W in the same cycle)   1
``bvalid``                                      2
``rvalid`` after the AR handshake               4
==============================================  ======================

Beside the write and the read in flight, one more of each kind can wait in
its holding registers, so two reads or two writes can be open at the pins.
``awready``, ``wready`` and ``arready`` are high from the first clock edge of
a reset (the master's valid outputs are low then) and take a transfer in the
first cycle after it. Responses are always ``OKAY``. The two low address bits are ignored, so
an access to a byte address inside a register reaches that register with the
strobes given.

3. Counters
===========

The 108 counters of the map live in a 128 x 64 one-read one-write register
file behind ``tm_ram_1r1w``. Each word holds the 48-bit count and the 16-bit
high half latched by the last ``CNT_LO`` read of that counter, so every
counter has its own latch. The counter indices, which are also the bits of
the event vector of the file, are listed below.

============  ==============================  =============================
Index         Counter                         Event input
============  ==============================  =============================
14p + k       port p, counter k               ``ev_port`` bit 14p + k
56 + 8e + c   tail drops, egress e, class c   ``ev_tail_drop`` bit 8e + c
88            evictions                       ``ev_evict``
89 + 2e       orphans, ring egress e          ``ev_orphan`` bit e
90 + 2e       replacements, ring egress e     ``ev_replace`` bit e
93 + i        capture overflow, input i       ``ev_cap_overflow`` bit i
96 + 6p + k   peer delay, ring port p, k      ``ev_pd`` bit 6p + k
============  ==============================  =============================

Each counter has an 8-bit pending register in flops that adds its events in
the cycle they arrive. A read-modify-write loop visits one counter per
cycle, in turn, and folds its pending count into the stored value. A host
read of a counter takes the next slot for that counter, so its value and the
stored value are the same sum. Events that arrive in the cycle of the fold
stay pending, so no event is lost. Host reads take at most one slot in four,
so a counter is folded at least once every 144 cycles and its pending count
stays below 255 even with an event in every cycle. An assertion checks that
bound.

The stored words are held in two RAM banks of 64 words, the lower and the
upper half of the counter index, which the RAM wrapper builds from
flip-flops. A single 128-word register file put all of its pins on one edge,
where the router of the top left shorts. The banks are not cleared by reset.
A valid bit per word, cleared by reset, makes a word read as zero until its
first write, so every counter reads zero after reset without a sweep. A word
is written one cycle after its fold, from a register, and a bank returns old
data when one address is read and written in the same cycle, so the words of
the two previous slots are forwarded.

4. Free cells
=============

``BUF_FREE`` is formed from the switch's ``free_cells``, which is registered
once in ``buf_free``. A low-water register takes the smaller of itself and
the registered count in every cycle. A read of ``BUF_FREE`` returns the count
and the smaller of the two, and in the cycle its data is taken the low-water
register is loaded with the count, so the next read starts from it. The
low-water register is held at its maximum, and both fields read 0, until the
cycle after ``init_done`` rises, which is the first cycle whose registered
count was sampled with initialization done. A dip of one cycle is kept, and the count read is
the switch's count of one cycle before the read data is selected. The count
and the low-water register are ``TM_CELL_W`` + 1 bits wide, and each is
zero-extended to its 12-bit field in every build.

The reset reservation of class 7 in ``QUEUE`` is ``TM_TOP_RESERVE`` of
``tm_defs.vh``, which follows the cell count (Switch datasheet, section
2.1.1). Every other reset value is the same in every build.

5. Interrupts
=============

``irq`` is the OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``, taken from registers.
Each status bit is set by its event and cleared by a write of 1. The event is
applied after the clear, so an event in the cycle of the clearing write
leaves the bit set. The events are listed below.

===  ===========================================  ===========================================
Bit  Event                                        Set condition
===  ===========================================  ===========================================
0    initialization done                          rising edge of ``init_done``
1    transmit timestamp FIFO not empty            every cycle the FIFO holds an entry
2    transmit timestamp FIFO overflow             an entry with the request bit was lost
3    duplicate-table eviction                     ``ev_evict``
4    tail drop at any egress                      any bit of ``ev_tail_drop``
5    a capture FIFO not empty                     every cycle any field of ``cap_count`` is
                                                  not zero
6    capture FIFO overflow                        any bit of ``ev_cap_overflow``
7    peer-delay fault on ring A                   any of ``ev_pd`` bits 4:0
8    peer-delay fault on ring B                   any of ``ev_pd`` bits 10:6
9    orphan Follow_Up                             any bit of ``ev_orphan``
===  ===========================================  ===========================================

Because bits 1 and 5 follow their FIFO levels, writing 1 to either clears it
only once its FIFOs are empty. The answered requests (``ev_pd`` bits 5 and
11) and the replacements count without an interrupt.

6. Transmit timestamp FIFO
==========================

The FIFO holds 16 entries of tag, egress port and 96-bit time in flops. Ring
MAC A and ring MAC B each report an egress timestamp with a 9-bit tag whose
bit 8 is the frame's timestamp request. Only requested entries are stored.
When both ports report in one cycle, port A is written first. A pop in the
same cycle frees its slot for a new entry. An entry that finds the FIFO full
is dropped and sets status bit 2. A read of ``TS_FRAC`` pops the head entry,
and the ``TS_*`` registers read zero while the FIFO is empty.

7. Configuration outputs
========================

The configuration buses and their packing are given below. Ports and
egresses are numbered 0 ring A, 1 ring B, 2 interlink, 3 host, and queue
index q is 8e + c.

========================  =====  ====================================================
Output                    Width  Contents
========================  =====  ====================================================
``cfg_port_enable``       4      ``CTRL`` bits 3:0
``cfg_mode``              3      ``CTRL`` bits 6:4
``cfg_own_mac``           48     ``OWN_MAC_HI`` 15:0, ``OWN_MAC_LO``
``cfg_max_len``           14     ``MAX_LEN``
``cfg_aging``             16     ``AGING``
``cfg_suppress_age``      16     ``SUPPRESS_AGE``
``cfg_ptp_class``         3      ``SPECIAL_CLASS`` bits 2:0
``cfg_sup_class``         3      ``SPECIAL_CLASS`` bits 6:4
``cfg_prp_keep``          1      ``PRP_CFG`` bit 0
``cfg_redbox_lan``        1      ``PRP_CFG`` bit 1
``cfg_netid``             3      ``PRP_CFG`` bits 6:4, 1 after reset
``cfg_host_addr``         196    entry n at bits 49n+48:49n, {valid, address}
``cfg_pcp_map``           108    port p at bits 27p+26:27p, ``PCP_MAP`` bits 26:0
``cfg_strict``            16     egress e at bits 4e+3:4e
``cfg_quantum``           512    queue q at bits 16q+15:16q
``cfg_reserve``           384    queue q at bits 12q+11:12q, ``QUEUE`` bits 11:0
``cfg_limit``             384    queue q at bits 12q+11:12q, ``QUEUE`` bits 27:16
``cfg_phy_rx_lat``        64     ring A in bits 31:0, ring B in bits 63:32
``cfg_phy_tx_lat``        64     ring A in bits 31:0, ring B in bits 63:32
``cfg_phc_addend``        40     ``PHC_ADDEND_NS``, ``PHC_ADDEND_FRAC``
``cfg_clock_state``       2      ``CLOCK_STATE`` bits 1:0
``cfg_pps_enable``        1      ``PPS_CTRL`` bit 0
``cfg_pps_width``         28     ``PPS_WIDTH`` bits 27:0
``cfg_clock_id``          64     ``CLOCK_ID_HI``, ``CLOCK_ID_LO``
``cfg_ptp_domain``        8      ``PTP_CFG`` bits 7:0
``cfg_ptp_sdo``           4      ``PTP_CFG`` bits 11:8
``cfg_ptp_log_interval``  8      ``PTP_CFG`` bits 23:16
``cfg_tc_enable``         1      ``TC_CTRL`` bit 0
``cfg_tc_age``            16     ``TC_AGE``
``cfg_asym``              64     ring A in bits 31:0, ring B in bits 63:32
``cfg_pd_resp_enable``    2      ``PD_CTRL`` bit 0 of ring port p at bit p
``cfg_pd_init_enable``    2      ``PD_CTRL`` bit 1 of ring port p at bit p
``cfg_pd_one_step``       2      ``PD_CTRL`` bit 2 of ring port p at bit p
``cfg_pd_avg_depth``      8      ``PD_CTRL`` bits 11:8 of ring port p at bits 4p+3:4p
``cfg_pd_interval``       64     ``PD_INTERVAL`` of ring port p at bits 32p+31:32p
``cfg_pd_max_delay``      64     ``PD_MAX_DELAY``, packed as above
``cfg_pd_min_delay``      64     ``PD_MIN_DELAY``, packed as above
``cfg_pd_loss_limit``     16     ``PD_LOSS_LIMIT`` of ring port p at bits 8p+7:8p
========================  =====  ====================================================

A write of ``PHC_CMD`` bit 0 or bit 1 gives a one-cycle ``phc_set_valid`` or
``phc_step_valid`` in the cycle after the write, with the values of
``PHC_SEC_HI``, ``PHC_SEC_LO`` and ``PHC_NS``. Bit 2 copies ``time_bus`` into
the latch registers in the cycle of the write.

``pd_restart`` bit p is high for one cycle, the cycle in which the registers
are updated, after every write to ``PHY_RX_LAT``, ``PHY_TX_LAT`` or ``ASYM``
of ring port p, whatever its strobes.

8. Timing inputs
================

The status inputs of the timing block are listed below.

=====================  =====  ==============================================================
Input                  Width  Contents
=====================  =====  ==============================================================
``cap_count``          9      entries of capture input i at bits 3i+2:3i
``cap_head``           288    head entry of input i at bits 96i+95:96i
``ev_cap_overflow``    3      one-cycle pulse per lost edge of input i
``pd_delay``           64     ``PD_DELAY`` of ring port p at bits 32p+31:32p
``pd_nrr``             64     ``PD_NRR``, packed as above
``pd_delay_valid``     2      ``PD_STATUS`` bit 0 of ring port p at bit p
``pd_nrr_valid``       2      ``PD_STATUS`` bit 1
``pd_pending``         2      ``PD_STATUS`` bit 2
``ev_pd``              12     ring port p at bits 6p+5:6p, counter k of the interface
                              specification, section 4.14, at bit k
``ev_orphan``          2      ring egress e at bit e
``ev_replace``         2      ring egress e at bit e
=====================  =====  ==============================================================

The ``EVT_*`` registers of input i show ``cap_count`` and ``cap_head`` of
that input. While its count is zero, every field but ``EVT_INFO`` reads 0.
``cap_pop`` bit i is high for one cycle, the cycle in which the read data is
selected, for every read of ``EVT_FRAC`` of input i, also when the FIFO is
empty, because the PHC ignores a pop of an empty FIFO. No other read
changes the head entry, so a capture is read whole in any order, and reads
of the three inputs can be interleaved. The next read is issued at least
two cycles after the pop, so it sees the new head.

9. Verification
===============

The suite ``host_regs`` runs the block alone against the register model
``dv/model/regs_model.py``, which is written from the interface
specification. The testbench adds counter 13 of each port and ``BUF_FREE``
to the model, and checks ``BUF_FREE`` against the rule of section 4 with
the free-cell input driven by the test. A small model of the PHC capture
FIFOs stands in for ``tm_phc``, with the count and head registered and a pop
applied at the clock edge that samples it. The 28 tests are listed below,
and all of them pass.

=========================================  ==============================================================
Test                                       Cases
=========================================  ==============================================================
``test_first_cycle_after_reset``           an access in the first cycle after reset
``test_reset_values``                      every defined register and 60 undefined addresses
``test_random_access``                     400 random writes with random strobes, release-2 registers
                                           included
``test_write_and_read_together``           a write and a read of one register in the same cycle
``test_counters``                          all 108 counters under dense events
``test_counters_while_counting``           reads while every counter counts in every cycle
``test_counter_high_half``                 the per-counter high-half latch
``test_interrupts``                        bits 0, 3 and 4, the ``irq`` level and its enables
``test_timestamp_fifo``                    paired pushes, the request filter, overflow
``test_phc_access``                        set, step and latch commands, the addend
``test_config_outputs``                    the packing of every configuration output
``test_reset_mid_traffic``                 reset during writes, reads and events
``test_event_wins_over_clear``             an event in the exact cycle of the clearing write
``test_length_error_counter``              counter 13 of each port alone
``test_buf_free``                          before and after initialization, dips, a one-cycle dip,
                                           against the register model
``test_c_header``                          the C header compiled and compared with the model
``test_timestamp_bits_cleared``            bits 1 and 2 cleared with and without entries
``test_capture_reads``                     capture fields of three inputs read in random interleavings,
                                           repeated head reads, ``EVT_FRAC`` of an empty FIFO
``test_capture_empty_reads_zero``          every capture field of an empty FIFO reads 0 while its head
                                           still holds an old entry
``test_peer_delay_status``                 ``PD_STATUS``, ``PD_DELAY`` and ``PD_NRR`` of both ports
``test_peer_delay_restart``                ``pd_restart`` pulses for 80 random writes with strobes
``test_interrupt_bits_5_to_9``             the capture level bit, each fault source of bits 6 to 9,
                                           answered and replaced events without a bit, an event in
                                           the cycle of the clearing write
``test_ctrl_rule_and_mode_sweep``          random ``CTRL`` writes: the acceptance rule, ``STATUS`` bits 0
                                           to 2, ``IRQ_STATUS`` bits 0 and 13, one ``mode_sweep`` pulse
                                           per change
``test_prp_cfg_and_skew_time``             ``PRP_CFG`` and ``SKEW_TIME``: reset values, writes with
                                           strobes and their outputs
``test_clock_writes_while_servo_active``   clock writes ignored with ``IRQ_STATUS`` bit 13 while
                                           ``servo_active`` is set, the latch served, ``CLOCK_STATE``
                                           following the servo
``test_release3_counters``                 port counters 14 and 15, the servo and supervision counters:
                                           every event in one cycle, then random events
``test_interrupt_bits_10_to_14``           ring break, servo reject, servo state, node full and the
                                           ignored ``CTRL`` write, each setting its bit
``test_unit_register_reads_and_writes``    reads in the servo and supervision regions return the
                                           unit's word on a hit and 0 otherwise, writes are broadcast
=========================================  ==============================================================

The suite ``host_regs_ncell256`` builds the block with ``TM_NCELL`` = 256 and
``TM_CELL_W`` = 8, and the models take the same cell count. Its three tests
are listed below, and all of them pass.

==================================  ==============================================================
Test                                Cases
==================================  ==============================================================
``test_reset_values_small_buffer``  every defined register, ``QUEUE`` of class 7 with 26 cells
                                    among them, and 60 undefined addresses
``test_buf_free_small_buffer``      the cases of ``test_buf_free`` with a 9-bit free count
``test_c_header_small_buffer``      the C header compiled with ``TM_BUF_CELLS`` = 256
==================================  ==============================================================

Counts above 2^32 are not reached in simulation, so the high halves are only
seen as zero. Two faults put into the RTL by hand (a pop on every capture
field read, and bit 5 held as an edge instead of a level) each failed a
test. The bound checker also asserts that bit 5 is set in the cycle after a
capture FIFO holds an entry, that at most one ``cap_pop`` bit is high and
only two cycles after a read was issued, and that a ``pd_restart`` pulse
lasts one cycle and follows a write.

Synthesis of the block alone at the slow corner (``make synth-tm_host_regs``)
meets the 3.2 ns clock by all three measures, with 108 counters, of which the
two counter banks take about half of the cells. Its cells and slacks are
listed in Synthesis, section 3. Its layout routed every net, met setup and
hold at both corners and was proved equal to its RTL (Layout, section 4.1).
