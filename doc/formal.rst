.. =============================================================================
.. formal.rst : formal proofs of the switch, host and duplicate-table units
.. =============================================================================

#######################
Formal proofs datasheet
#######################

1. Design
=========

The proofs run on SymbiYosys with the Yosys SystemVerilog reader
(``read_slang``). Each proof is a harness module in ``dv/formal`` that
instantiates the unit as shipped, drives its inputs freely under stated
assumptions and checks the property with immediate assertions. A harness
reads internal state by hierarchical reference where an induction needs
strengthening invariants. Units are built at a small size where the full size
is beyond the solver: the duplicate table through its ``SETS``, ``WAYS``,
``STASH`` and ``WIN`` parameters, and the switch units through ``TM_NCELL``
and ``TM_CELL_W``, which a harness defines ahead of ``tm_defs.vh``.

``make formal`` runs every task of every ``.sby`` file, at most three at a
time (``FORMAL_JOBS``), each with a limit of 300 s (``FORMAL_TIMEOUT``). It
prints one line per task and writes the same lines and a total to
``build/formal/summary.txt``. A ``prove`` task passes only when SymbiYosys
reports a successful proof, and a ``bmc`` task only when no assertion fails to
its depth. A failure, an undecided proof, an error or a time-out fails the
target. A task listed in ``dv/known_issues.txt`` as ``formal.<task>`` still
fails the target, and its line names the known issue.

Every property is also written as concurrent SVA in a bound checker of
``dv/checkers``, which runs at full size in the simulation suites (section 6).

2. Proofs
=========

The proofs are listed below. "Full" is a proof for every reachable state by
k-induction at the depth given. "Bounded" is a bounded model check from reset
to the depth given, in cycles. The times were measured by ``make formal``
with three tasks in parallel, which took 190 s in all. The run of the
release's continuous integration took 158 s.

=========================  =====================================  ====================================  ===============  =============  ======  ======
Task                       Unit and size                          Property                              Engine           Kind, depth    Result  Time
=========================  =====================================  ====================================  ===============  =============  ======  ======
``axis_rx``                ``tm_axis_rx`` as shipped              no ``tready`` in reset or before      smtbmc yices     full, 20       pass    2 s
                                                                  ``init_done``, internal valid held
                                                                  with a stable beat
``axis_tx_il``             ``tm_axis_tx``, interlink              ``tvalid`` held until ``tready``      smtbmc yices     full, 20       pass    1 s
                                                                  with a stable beat, no ``tvalid``
                                                                  in reset, no ``s_ready`` after it
``axis_tx_host``           ``tm_axis_tx``, host                   as ``axis_tx_il``, 104-bit            smtbmc yices     full, 20       pass    2 s
                                                                  ``tuser``
``host_regs``              ``tm_host_regs`` as shipped            no ``awready``, ``wready`` or         smtbmc yices     full, 6        pass    12 s
                                                                  ``arready`` in reset, no response
                                                                  after it, ``bvalid`` and ``rvalid``
                                                                  held with a stable response
``head_fifo_ring``         ``tm_head_fifo``, 32 words, bypass     words between the pointers within     smtbmc yices     full, 4        pass    1 s
                                                                  the depth, bypass pointer inside
                                                                  the written words, no write over a
                                                                  word still to be read
``head_fifo_stream``       ``tm_head_fifo``, 8 words              as ``head_fifo_ring``                 smtbmc yices     full, 4        pass    1 s
``head_fifo_ring_meta``    ``tm_head_fifo``, 32 words, bypass     one timestamp per frame start in the  smtbmc yices     full, 6        pass    1 s
                                                                  FIFO, no timestamp overflow or
                                                                  underflow
``head_fifo_stream_meta``  ``tm_head_fifo``, 8 words              as ``head_fifo_ring_meta``            smtbmc yices     full, 6        pass    1 s
``queue``                  ``tm_queue``, 8 classes, 4 cells       class non-empty exactly while a cell  smtbmc bitwuzla  full, 3        pass    12 s
                                                                  of it is queued, head and dequeue
                                                                  are the cell that entered first
``egress``                 ``tm_egress`` ring A and a             a queued class 7 frame is dequeued    smtbmc yices     bounded, 40    pass    55 s
                           ``tm_queue``, 4 cells                  within 24 cycles
``dup_lookup``             ``tm_dup_table``, 2 sets, 1 way,       every row or stash write after the    smtbmc bitwuzla  full, 4        pass    2 s
                           2 stash slots, window 8                sweep belongs to a COMMIT, MARK or
                                                                  SCRUB in stage 3
``dup_table``              as ``dup_lookup``, two sources         at most one delivery of a source and  abc bmc3         bounded, 22    pass    41 s
                           sharing their set in both banks        number, exactly one once a good copy
                                                                  was judged inside the window and all
                                                                  is settled
``buffer_writers``         ``tm_buffer``, 64 cells, all writers   a spare handed to a writer is free,   smtbmc yices     bounded, 76    pass    136 s
                                                                  no two writers get one cell, free,
                                                                  held and returning cells add up to
                                                                  64
``buffer_one_writer``      ``tm_buffer``, 64 cells, writer 0      as ``buffer_writers``                 smtbmc yices     bounded, 81    pass    189 s
=========================  =====================================  ====================================  ===============  =============  ======  ======

The harnesses of ``axis_tx``, ``queue``, ``egress``, ``dup_table`` and
``buffer_writers`` were also run once with a planted assertion that the trigger of
their property never occurs (a held beat, a dequeue from a class of two cells,
a wait above 20 cycles, a delivery, a settled pair delivered once, an append
to the free list). Each of these failed,
so those proofs do not pass for lack of reachable behaviour. The timestamp
failure shows the same for the head FIFO harness.

2.1 AXI handshakes
------------------

The adapters and the register block are proved at full size with every input
free apart from reset in the first cycle. ``tm_axis_rx`` also assumes that
``init_done`` is low in the cycle after reset and never falls until the next
reset, as the buffer drives it. No assumption is made on the AXI masters, so
the slave rules hold for any master.

2.2 Head FIFO and class queues
------------------------------

The head FIFO proof leaves the writer and bypass pops free and assumes only
that admission gives ``bp_go`` while ``bp_holding`` is high, which covers
the go of the second hold while the first frame streams. The timestamp
property compares the timestamp count with the frame starts between the word
pointers, which the harness counts from the FIFO memory. A frame start written
in the cycle where one is read may find four timestamps held.

The class queue proof keeps for every cell whether it is queued, its class
and its place in the class, and checks the queue outputs and its list state
(counts, tails, heads, the next-frame RAM and the pending next-pointer read)
against them. The assumptions are those the egress and admission give: a cell
is queued at most once per egress, a dequeued cell is not queued again within
3 cycles or while the queue still reads its next pointer, and the scheduler
dequeues only a valid head, of a class queued a cycle or more before, while
the queue is not busy.

2.3 Egress progress
-------------------

The egress proof connects ``tm_egress`` (ring egress A) to a ``tm_queue`` of
4 cells and plays the rest of the switch: the 8-slot schedule from reset,
descriptor and end-RAM grants within 4 cycles of the request with the answer
one cycle later, releases taken within 4 cycles, every frame complete (no open
writer record) and stored in one cell (1 to 44 bytes), no ``SEQ_NEW``
descriptors, no bypass, no local frames and a consumer that takes every beat.
Class 7 is strict and the configuration stays fixed after reset.

The wait counts the cycles in which class 7 is non-empty and no class 7 frame
is dequeued. It stays within 24 cycles to depth 40. A bound of 20 fails in a
trace of 25 cycles: the descriptor and end reads of the class 7 head each wait
4 cycles behind those of the round-robin candidate, whose cell read then takes
the egress read slot, so the class 7 cell is read one schedule round later. A
bound of 22 was left undecided after 8 minutes. The depth covers a class 7
frame queued up to 15 cycles after reset behind a frame of the largest size
modelled (11 beats). Longer frames in progress add their remaining beats to
the wait, which the simulation checker of section 6 bounds.

2.4 Duplicate table
-------------------

The table is built with ``SETS`` 2, ``WAYS`` 1, ``STASH`` 2 and ``WIN`` 8, so
the sweep after reset takes 2 cycles. The two sources are 0x000000000001 and
0x000000000201, which share their set in both banks. One of them and one
number are watched, both free but fixed. Ring A and ring B look up one frame
at a time: a request is held with its fields until taken, a fate comes only
for a frame looked up, the fates of one port are at least 12 cycles apart
(below any frame on the ring), and the next request follows the fate by at
least 4 cycles. Numbers of the watched source stay within 1,024 of the watched
number. Aging, MARK and the suppression list are off, and the interlink is
tied off as in release 1. The suppression list sets only the forward flag, so
it plays no part in delivery.

A delivery is a NEW verdict with a good fate, or a DEFER verdict with a good
fate whose named frame settles as failed. The harness follows a deferred copy
from its verdict, so a settlement before the copy's own fate is kept. It
checks that the watched pair is delivered at most once, and exactly once when
a copy with a good fate was judged other than STALE and 8 cycles have passed
with no request, frame, verdict or deferred copy open. Within the depth both
ports look up one frame each with any timing of requests, fates, verdicts,
COMMITs and settlements, and one port looks up a second frame. A delivery is
first reachable at cycle 10 and a settled delivery at cycle 17.

2.5 Cell conservation
---------------------

The buffer proof covers the part of the switch that owns the cells: the free
list, the spare FIFOs of the four writers and the free request FIFO of
``tm_buffer`` at 64 cells. The writers and the egress releases are replaced by
assumptions: a writer writes in its own slot and links only cells it holds,
writer 0 and the egress releases return frames of one or two held cells
linked head to tail, a return is held with its fields until taken, and two
returns never share a cell. The readers are tied off. The harness keeps the
state of every cell (free, held, or returned and waiting in the free FIFO)
and counts the held and returning cells as they move.

The initialization writes the 64 links one a cycle, so ``init_done`` rises at
cycle 65. ``buffer_writers`` lets all four writers take spares and leaves 11
cycles of traffic. In them spares are popped and taken, frames are returned,
and the first append of a returned frame to the free list is reached at cycle
73, but no writer holds two spares yet. ``buffer_one_writer`` keeps writers 1
to 3 idle, which makes each cycle cheaper, and reaches cycle 81, where writer
0 takes its second spare. A returned cell is appended at the tail of a
64-cell list, so it is not handed out again within either depth, and longer
runs were not affordable (cycle 77 of ``buffer_writers`` alone took over 2
minutes).

A planted fault in a copy of ``tm_buffer`` that leaves a taken spare at the
head of its spare FIFO is found by ``buffer_one_writer`` (a writer takes a
held cell at cycle 80), not by ``buffer_writers``, and by the ownership
checker of section 6 in ``test_random_all_ports`` of the ``switch`` suite.

3. Faults found
===============

The proofs below found a fault in the RTL, which was then fixed. They stay
in the target.

==========================  =================================================================
Task                        Case
==========================  =================================================================
``head_fifo_ring_meta``,    ``meta_full`` compared ``meta_wp_reg - meta_rp_reg`` with the
``head_fifo_stream_meta``   32-bit ``META_DEPTH``, so the 3-bit difference was taken in 32
                            bits and the test never fired once ``meta_wp_reg`` had wrapped
                            below ``meta_rp_reg``. Trace of 10 cycles after reset: eight
                            one-beat frame starts are written while the writer pops four,
                            leaving ``meta_wp_reg`` at 0 and ``meta_rp_reg`` at 4.
                            ``in_full`` stayed low, a ninth frame start was taken without a
                            pop, and its timestamp overwrote that of the oldest frame not
                            yet read. The difference is now a 3-bit wire, and both proofs
                            close by induction.
==========================  =================================================================

4. Not proved
=============

The ring ingress never meeting a full head FIFO depends on the cell writer
and the buffer schedule, and is checked in simulation only
(``a_ring_no_overflow``). Cell conservation through the cell writers,
admission and the egresses is proved only with those units replaced by the
assumptions of section 2.5, and is checked at full size in simulation.

5. Sizes
========

The small sizes do not change the shipped builds. The duplicate-table
parameters default to 256 sets, 4 ways, a 16-slot stash and a 64-number
window, and the lint, elaboration and the ``dup_table``, ``dup_smoke`` and
``fwd`` suites pass unchanged with them. At the small size only the low bits
of the 8-bit set hashes address the RAM.

6. Simulation counterparts
==========================

The bound checkers below carry the same properties as concurrent SVA at full
size.

=========================  ===========================  =====================================================
Checker                    Suite                        Properties
=========================  ===========================  =====================================================
``tm_axis_rx_chk``         ``axis``                     ``a_ready_in_reset``, ``a_ready_before_init``,
                                                        ``a_valid_held``
``tm_axis_tx_chk``         ``axis``                     ``a_valid_in_reset``, ``a_valid_held``,
                                                        ``a_ready_in_reset``
``tm_host_regs_chk``       ``host_regs``                ``a_no_ready_in_reset``, ``a_no_response_after_reset``,
                                                        ``a_bvalid_held``, ``a_rvalid_held``
``tm_head_fifo_chk``       ``switch``                   ``a_words_bounded``, ``a_bypass_inside``,
                                                        ``a_write_free_word``, ``a_meta_no_overflow``,
                                                        ``a_meta_no_underflow``
``tm_queue_chk``           ``switch``                   ``a_deq_in_order``, ``a_deq_not_empty``,
                                                        ``a_nonempty`` and ``a_head`` against a reference list
``tm_egress_chk``          ``switch``                   ``a_top_class_starts``: a complete class 7 frame at
                                                        the head of a strict class is dequeued within
                                                        ``MAX_LEN / 4 + 25`` cycles in which the consumer
                                                        takes beats (ring egresses)
``tm_dup_once_chk``        ``dup_table``,               ``a_lookup_read_only``, ``a_deliver_once`` over the
                           ``dup_smoke``                deliveries of the last 2^16 cycles (cleared on an
                                                        eviction), ``a_defer_room``
``tm_cell_owner_chk``      ``switch``                   ``a_take_free``, ``a_free_once``,
                                                        ``a_chain_to_tail``, ``a_cells_add_up``
=========================  ===========================  =====================================================

``tm_cell_owner_chk`` keeps the owner of every cell at full size: a cell
becomes held when a writer takes it as a spare, and free when the frame
holding it is returned, found by following the chain from the frame's head
through the link writes. ``tm_dup_once_chk`` follows ring A and ring B frames
from request to fate as the formal harness does. None of the new assertions
fired in the ``switch``, ``dup_table`` and ``dup_smoke`` suites. The timestamp
overflow of section 3 was not reached by the ``switch`` suite.
