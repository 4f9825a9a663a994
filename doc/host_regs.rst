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
them to the units as packed configuration buses, and contains three
sub-blocks: the counter file (``tm_host_counters``), the transmit timestamp
FIFO (``tm_host_ts_fifo``) and the interrupt logic. The register map, reset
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

One write and one read can be outstanding. ``awready``, ``wready`` and
``arready`` are low while ``rst`` is high and high in the first cycle after
it. Responses are always ``OKAY``. The two low address bits are ignored, so
an access to a byte address inside a register reaches that register with the
strobes given.

3. Counters
===========

The 90 counters (14 per port, 32 tail-drop counters, evictions and orphan
Follow_Ups) live in a 128 x 64 one-read one-write register file behind
``tm_ram_1r1w``. Each word holds the 48-bit count and the 16-bit high half
latched by the last ``CNT_LO`` read of that counter, so every counter has its
own latch. The counter index is 14p + k for port counters, which is also the
bit of ``ev_port`` that counts them, 56 + 8e + c for tail drops, 88 for
evictions and 89 for orphans.

Each counter has an 8-bit pending register in flops that adds its events in
the cycle they arrive. A read-modify-write loop visits one counter per
cycle, in turn, and folds its pending count into the stored value. A host
read of a counter takes the next slot for that counter, so its value and the
stored value are the same sum. Events that arrive in the cycle of the fold
stay pending, so no event is lost. Host reads take at most one slot in four,
so a counter is folded at least once every 180 cycles and its pending count
stays below 255 even with an event in every cycle. An assertion checks that
bound.

The file is not cleared by reset. A valid bit per word, cleared by reset,
makes a word read as zero until its first write, so every counter reads zero
after reset without a sweep. The register file returns old data when one
address is read and written in the same cycle, so the word written in the
previous slot is forwarded.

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
the switch's count of one cycle before the read data is selected.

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
===  ===========================================  ===========================================

Because bit 1 follows the FIFO level, writing 1 to it clears it only once the
FIFO is empty.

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
``cfg_host_addr``         196    entry n at bits 49n+48:49n, {valid, address}
``cfg_pcp_map``           108    port p at bits 27p+26:27p, ``PCP_MAP`` bits 26:0
``cfg_strict``            16     egress e at bits 4e+3:4e
``cfg_quantum``           512    queue q at bits 16q+15:16q
``cfg_reserve``           384    queue q at bits 12q+11:12q, ``QUEUE`` bits 11:0
``cfg_limit``             384    queue q at bits 12q+11:12q, ``QUEUE`` bits 27:16
``cfg_phy_rx_lat``        64     ring A in bits 31:0, ring B in bits 63:32
``cfg_phy_tx_lat``        64     ring A in bits 31:0, ring B in bits 63:32
``cfg_phc_addend``        40     ``PHC_ADDEND_NS``, ``PHC_ADDEND_FRAC``
========================  =====  ====================================================

A write of ``PHC_CMD`` bit 0 or bit 1 gives a one-cycle ``phc_set_valid`` or
``phc_step_valid`` in the cycle after the write, with the values of
``PHC_SEC_HI``, ``PHC_SEC_LO`` and ``PHC_NS``. Bit 2 copies ``time_bus`` into
the latch registers in the cycle of the write. The ``ASYM`` registers belong
to release 2 and read as zero.

8. Verification
===============

The suite ``host_regs`` runs the block alone against the register model
``dv/model/regs_model.py``, which is written from the interface
specification. The testbench adds counter 13 of each port and ``BUF_FREE``
to the model, and checks ``BUF_FREE`` against the rule of section 4 with
the free-cell input driven by the test. Its 16 tests pass: reset values of every defined register and
of 60 undefined addresses, an access in the first cycle after reset, 400
random writes with random strobes, a write and a read of one register in the
same cycle, all counters under dense events, reads while every counter counts
in every cycle, the per-counter high-half latch, interrupts with the event in
the exact cycle of the clearing write, the timestamp FIFO with paired pushes
and overflow, PHC commands and latch, the packing of every configuration
output, a reset in the middle of traffic, counter 13 of each port alone,
``BUF_FREE`` before and after initialization with dips between reads and a
dip of one cycle, and a compiled check of the C header against the model. Counts above 2^32 are not reached in simulation,
so the high halves are only seen as zero.

Synthesis of the block alone at the slow corner (``make synth-tm_host_regs``)
meets the 3.2 ns clock by all three measures, with 90 counters and
``BUF_FREE``, at 21,810 cells. The netlist and register-path slacks are
463 ps, on the counter fold from the slot's init flag through the pending
multiplexer and the 48-bit add to the register file's write data. The layout
estimate leaves 6 ps, on the path from ``rst`` through its fan-out to
``s_axil_arready``.
