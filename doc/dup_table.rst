.. =============================================================================
.. dup_table.rst : duplicate-discard table and its lookup pipeline
.. =============================================================================

#############################
tm_dup_table design datasheet
#############################

1. Design
=========

``tm_dup_table`` decides for every ring frame whether its source and sequence
number have been seen before. It holds 2,048 entries in two single-port RAM
banks of 256 sets by 4 ways and a 16-entry stash in registers. A LOOKUP only
reads the table. A frame's number enters the table when ``tm_fwd`` reports its
fate as good, through a COMMIT that the unit queues itself. MARK records the
frames that the node sends into the ring, and SCRUB removes entries by age.

All operations pass one pipeline. An operation is issued at most every second
cycle, reads its two candidate rows in the issue cycle and writes one or both
rows back three cycles later, so the single RAM port of each bank never has a
read and a write in the same cycle. Each operation sees the row writes of all
operations issued before it, so the table behaves as if the operations ran
one at a time in issue order.

The unit is split into the modules below.

=================  ============================================================
Module             Function
=================  ============================================================
``tm_dup_table``   init sweep, coarse time, pipeline, RAM banks, verdicts
``tm_dup_arb``     issue arbiter and the older-number rule
``tm_dup_track``   in-flight registers, COMMIT queue, settlements, suppression
``tm_dup_stash``   16-entry stash, key compare and eviction order
``tm_dup_entry``   classification and update of one entry
=================  ============================================================

2. Ports
========

Requester index 0 is ring A, 1 is ring B and 2 is the interlink (section
6.5). The ports are listed below.

=====================  ======  ===============================================
Port                   Dir     Function
=====================  ======  ===============================================
``init_done``          out     the sweep after reset has ended
``cfg_aging``          in      aging limit in coarse units of 2^16 cycles
``cfg_suppress_age``   in      suppression lifetime in units of 1,024 cycles
``lk_valid/ready``     in/out  LOOKUP handshake per requester
``lk_src, lk_seq``     in      source MAC and sequence number per requester
``vd_valid``           out     one-cycle verdict pulse per requester
``vd_code``            out     NEW, DUP, STALE or DEFER (``TM_VD_*``)
``vd_forward``         out     the frame may be forwarded on the ring
``vd_gen``             out     generation given to this LOOKUP
``vd_wait_port/gen``   out     frame a DEFER waits for
``fate_valid, ok``     in      fate of the requester's latest frame
``settle_*``           out     outcome of a frame for deferred copies
``mk_valid/ready``     in/out  MARK handshake
``mk_src, mk_seq``     in      source and number of a frame sent into the ring
``ev_evict``           out     one-cycle pulse when a live stash entry is evicted
=====================  ======  ===============================================

Every output is driven from a register except ``lk_ready`` and ``mk_ready``,
which are granted in the cycle of the request. The verdict fields of all three
requesters carry the same value, and ``vd_valid`` selects the one it belongs
to.

3. Storage
==========

3.1 Entry
---------

An entry is 211 bits wide and a RAM row holds 4 entries, way 0 in the low
bits. The fields are listed below.

===========  ========  =======================================================
Field        Bits      Meaning
===========  ========  =======================================================
valid        0         entry in use
src          48:1      source MAC
top          64:49     newest sequence number recorded
rx_a         128:65    bit i: number ``top - i`` received on ring A
rx_b         192:129   bit i: number ``top - i`` received on ring B
local        193       set by MARK
seen         210:194   coarse time of the last COMMIT or MARK
===========  ========  =======================================================

3.2 Sets and stash
------------------

With the source bytes ``b0 = src[7:0]`` to ``b5 = src[47:40]``, bank 0 uses set
``b0 ^ b1 ^ b2 ^ b3 ^ b4 ^ b5`` and bank 1 uses set
``b0 ^ rol1(b1) ^ rol2(b2) ^ rol3(b3) ^ rol4(b4) ^ rol5(b5)``. A source may
live in the 4 ways of its bank 0 set, the 4 ways of its bank 1 set or any of
the 16 stash slots, and never in two places at once.

A COMMIT or MARK that finds no entry allocates one. It takes the candidate
set with more free ways (bank 0 on a tie) and its lowest free way. When both
sets are full it takes the lowest free stash slot, and when the stash is full
it evicts the stash entry with the oldest last-seen time (the lowest slot on a
tie) and pulses ``ev_evict``. The stash keeps a 16 by 16 order matrix for
this, updated on each stash write, so that the choice is a 16-input AND per
slot.

After reset the unit writes every row of both banks to zero, one row per
cycle, and raises ``init_done`` 256 cycles after the reset ends. The stash
valid bits are reset. ``lk_ready`` and ``mk_ready`` stay low until
``init_done``.

4. Operations
=============

For an entry E and a number s, s is ahead when ``(s - E.top) mod 2^16`` lies
in 1 to 32,767, in the window at bit ``back = (E.top - s) mod 2^16`` when
``back`` is 63 or less, and stale otherwise. The operations are listed below.

==========  ===================================================================
Operation   Effect
==========  ===================================================================
LOOKUP      Returns NEW when the source is absent or s is ahead, DUP when s is
            in the window with ``rx_a`` or ``rx_b`` set, NEW when both are
            clear, STALE when s is behind the window. A NEW result then
            becomes DUP when a frame with the same source and number is good
            but not yet committed, or DEFER when another requester's such
            frame is still pending. A good frame of the same port also sets
            forward to 0. The table is not written.
COMMIT      Finds or allocates the entry (``top = s``, bits clear), slides the
            window when s is ahead (cleared when by 64 or more), sets the
            requester's bit at the number and refreshes ``seen``. A stale
            number changes no bit. An interlink COMMIT sets no ring bit.
MARK        As COMMIT, but sets both bits and ``local``.
SCRUB       Reads set i of both banks and stash slot ``i mod 16``, and clears
            the valid bit of every entry older than ``cfg_aging``.
==========  ===================================================================

``vd_forward`` is 1 except when s is in the window and the requester's own
bit is set, when the suppression list holds the requester, source and number,
or when the result is STALE. A stale frame is never forwarded, in any mode.

A number that is neither ahead nor in the window is stale only while the
entry is young. When the entry's last refresh is more than
``cfg_skew_time`` + 1 coarse units old (``now - seen > cfg_skew_time + 1``)
and ``cfg_skew_time`` is not 0, the number restarts the window instead: the
LOOKUP returns NEW, and the write that records it sets ``top`` to the number
with only its own bits set and pulses ``ev_window_restart`` for its
requester (bit 0 ring A, bit 1 ring B, bit 2 interlink). The coarse unit is
2^16 cycles.

5. Pipeline
===========

An operation issued in cycle t passes the stages below. Issue happens only in
every second cycle (the issue phase), and row writes fall in the other phase.

=======  =====  ===============================================================
Stage    Cycle  Work
=======  =====  ===============================================================
issue    t      arbitration, hashes, RAM read of both candidate rows
1        t + 1  compare of the 8 ways and 16 stash slots with the source,
                compare with the in-flight, committing and suppression
                registers, test whether the operation in stage 3 writes the
                same source
2        t + 2  previous row write applied to the rows read, entry select,
                window arithmetic, free ways and the allocation target
3        t + 3  verdict, entry update, row write-back or stash write
out      t + 4  ``vd_valid`` and ``ev_evict``
=======  =====  ===============================================================

Because issues are two cycles apart, only the operation issued just before
can write after an operation's read. Stage 2 therefore replaces the read data
with that operation's written way and clears the hits on entries it removed
(SCRUB or eviction). When that operation wrote the same source, stage 2 takes
its entry and location directly, which covers a source allocated just before.
Stash data are read in stage 2, after the previous write.

6. Requesters
=============

6.1 Arbitration
---------------

In each issue phase a queued COMMIT goes first, in the order of the fates that
queued it. Otherwise ring A, ring B, the interlink and MARK are served round
robin, and SCRUB takes a phase that none of them wants. When ring A and ring
B both request the same source, the one with the newer number is held back
until the other is taken, and the pointer then moves to the port that was
held back, so that MARK cannot pass it twice.

6.2 In-flight registers
-----------------------

Each LOOKUP loads its requester's in-flight register with the source, the
number and the next generation (``vd_gen``, 4 bits, wrapping). The register is
pending until the fate. A good fate moves the frame to the requester's
committing register and queues its COMMIT, and the committing register answers
compares until the COMMIT is issued. Every operation issued later sees the
COMMIT's write through the table or the stage 2 bypass. A failed fate releases
the register and writes the suppression list.

A LOOKUP compares the other requesters' pending and good registers, and the
good register of its own port, in stage 1. A DEFER names
the lowest matching port. A fate of that frame that arrives in stages 1 to 3
resolves the verdict instead (DUP if good, NEW if failed).

6.3 Settlements
---------------

Each fate is broadcast once on ``settle_*``, at the earliest two cycles after
the fate, one per cycle and the lowest port first. A DEFER is decided in stage
3 only when the fate has not yet arrived, so it leaves at least one cycle
before the settlement of the frame it names.

6.4 Suppression list
--------------------

The list has 8 entries of requester, source, number and write time, written in
turn. A failed fate writes the slot under the pointer, which holds the oldest
write. An entry stops matching ``cfg_suppress_age x 1,024`` cycles after its
fate. A value of 0 disables the list.

6.5 Interlink requester
-----------------------

Requester 2 is the interlink. ``tm_fwd`` raises ``lk_valid[2]`` with
``lk_src[2]`` and ``lk_seq[2]`` once an interlink frame that needs the
verdict (a tagged frame in QuadBox mode, a frame with a valid trailer in
HSR-PRP RedBox mode) has ended good, and holds them until ``lk_ready[2]``.
The frame's outcome is final at that point, so the interlink never holds a
pending in-flight register, and ``fate_valid[2]`` and ``fate_ok[2]`` are
ignored. The interlink shares the fourth round-robin place with MARK. When
both ask, they take that place in turn.

``lk_ready[2]`` is asserted in the issue cycle t of the grant, as for the
rings, and stays low while an earlier interlink LOOKUP is still in the
pipeline or its deferral is open, as described below. The verdict comes with
``vd_valid[2]`` in cycle t + 4. Its fields mean the following for the
interlink.

============  ================================================================
``vd_code``   Interlink frame
============  ================================================================
NEW           sent to both ring ports; the table recorded the number on both
              paths, as MARK does, in cycle t + 3
DUP           dropped and counted as a duplicate; table unchanged
STALE         dropped and counted as stale; table unchanged
DEFER         held until the settlement named by ``vd_wait_port`` (always 2)
              and ``vd_wait_gen`` (this LOOKUP's ``vd_gen``)
============  ================================================================

``vd_forward`` is 1 for NEW and 0 otherwise. A DEFER is given when a ring
copy of the same source and number is pending in its in-flight register. The
table itself then waits for the fates of every ring copy that was pending at
stage 1. The first good fate settles the interlink frame with
``settle_ok`` = 1 (drop, count a duplicate). When all of them have failed it
is settled with ``settle_ok`` = 0 (send to both ring ports), and the table
records the number on both paths through the MARK place, ahead of MARK. The
settlement uses the ordinary bus (``settle_port`` = 2, ``settle_gen`` = the
deferred LOOKUP's generation), three cycles after the deciding fate at the
earliest and after the ring settlements of the same cycle. A deferred
interlink frame is settled exactly once, and never before its DEFER.

While an interlink frame is deferred, or settled to be sent and not yet
recorded, a ring LOOKUP of the same source and number gets DUP with
``vd_forward`` = 0, because the number is then taken either by the ring copy
that was pending or by the interlink frame.

7. Aging
========

The coarse time advances every 2^16 cycles and the last-seen field is 17 bits
wide. When ``cfg_aging`` (N) is not 0, a SCRUB walk of the 256 sets starts at
each advance. An entry is removed when its age in coarse units is greater
than N. For an entry refreshed in cycle T (the COMMIT or MARK write, at most
10 cycles after its fate in release 1), the bounds are:

* it is never removed by aging before cycle ``T + N x 2^16``,
* it is gone by cycle ``T + (N + 1) x 2^16 + W``, where W is the length of
  one walk.

A walk needs 256 SCRUB issues, which take 512 cycles on an idle table and
more under load, because SCRUB has the lowest priority. The contract's bound
of ``(N + 2) x 2^16`` holds while W stays below 2^16 cycles, which ring traffic
at line rate leaves ample room for. Eviction order compares last-seen values
directly, which is exact while the stash entries were refreshed within 2^16
coarse units of each other. With aging disabled, entries are never removed by
age, and an entry older than 2^17 coarse units can look young when aging is
enabled again.

8. Timing
=========

The figures below hold for release 1 with the interlink tied off.

=============================================  ===============================
Figure                                         Value
=============================================  ===============================
issue spacing                                  2 cycles minimum
acceptance (``lk_ready``) to ``vd_valid``      4 cycles
request to ``vd_valid``, worst case            13 cycles
fate to settlement                             2 to 4 cycles
fate to COMMIT issue                           1 to 6 cycles
reset release to ``init_done``                 256 cycles
=============================================  ===============================

A request may wait one cycle for the issue phase and then lose at most four
issue phases: two queued COMMITs, the other ring and MARK. With the interlink
active, a third COMMIT and the interlink's own turn add two phases and the
worst case becomes 17 cycles, above the 14 of the contract.

9. Verification
===============

The unit testbench in ``dv/tests/dup_table`` drives the pins as ``tm_fwd``
does and checks every verdict against the model in ``dv/model/dup_model.py``.
The bound checker ``dv/checkers/tm_dup_table_chk.sv`` asserts the handshakes,
one verdict per accepted LOOKUP within 14 cycles, issue spacing, a DEFER
before the settlement it names, and a single valid copy of each source among
the ways and the stash that an operation reads.
``tm_dup_once_chk`` asserts that a LOOKUP never writes the table and that
ring A and ring B deliver each source and number at most once, where a
delivery is a NEW verdict with a good fate or a DEFER whose named frame
failed.

The parameters ``SETS``, ``WAYS``, ``STASH`` and ``WIN`` (256, 4, 16 and 64
as shipped) build a small table for the formal proofs, which are listed in the
Formal proofs datasheet.

The Murphi model ``dv/murphi/dup_protocol.m`` checks the contract at message
level: the frames of one ring source and of one source the node sends in,
corruption, skew, the commit queue, settlements and suppression. The model
``dv/murphi/dup_pipeline.m`` checks this pipeline cycle by cycle against an
atomic reference: the issue phase, the three stages, the previous-write
bypass, allocation into either bank and the stash, SCRUB, and fates that
arrive in every stage. ``make model`` runs both. The directed cases of
section 10 are in ``dv/tests/dup_smoke``.

10. Model results
=================

10.1 Message model
------------------

The message model takes 3-bit numbers, a window of 2 numbers and a skew
bound of 2 frames, ports A and B, and a ring source that runs at most 3
numbers ahead of its oldest open one. Every copy may be lost or end with
either fate, one copy of the run comes round the ring a second time on the
port it arrived on, and frames arrive short, so that a fate, a COMMIT and a
settlement can each come before or after any other operation. A second run
follows a source that the node sends in, with the node's numbers skipping one,
so that copies come back both inside and behind the window. A LOOKUP, a
MARK, a COMMIT, a returned verdict, a fate and a settlement are separate
steps in any order, except that a LOOKUP or MARK can pass a queued COMMIT
only in the cycle that the COMMIT was queued.

The properties below are checked in every state.

=====================================  ========================================
Property                               Form
=====================================  ========================================
at most once per source and number     error when a number is delivered twice
exactly once when a copy is intact     error when a number with a good copy
                                       is closed undelivered
frames sent in are never delivered     error on delivery of the node's source
no second forward in one direction     error when the returning copy is
                                       forwarded while its first pass is in
                                       the table or the suppression list
every DEFER is settled                 invariant: the awaited frame is in
                                       flight or its settlement is queued
=====================================  ========================================

The run has 8.7 million states and took 74 s on 8 threads. It passes with
the committing frames of the requester's own port compared (``OWN_GOOD``
true), which the RTL now does. With the comparison limited to the other
requesters, as the first contract stated it, the model fails in three steps: ring A's copy is judged NEW and
forwarded, its fate is good and its COMMIT is queued, and the same copy comes
round to ring A again and is looked up before the COMMIT issues. The table
does not hold the number yet and no other requester holds it, so the copy is
judged NEW and forwarded a second time.

Four limits were taken as assumptions, not as faults. The table's top and
every queued COMMIT stay within half the number space of the newest ring
number, which 16-bit numbers break only after 32,768 frames lost in a row. A
copy that the node sent in comes back before its source has moved half the
number space on. Each requester's COMMIT issues and its settlement is
broadcast before its next fate, which the pipeline model shows for ring A and
B. The forwarding unit can hold one deferred frame per port at a time.

10.2 Pipeline model
-------------------

The pipeline model has one set of one way in each bank and one stash slot,
ring LOOKUPs of source 0 with numbers 0 and 1 in a 2-bit space, MARK of
sources 1 and 2, SCRUB with a one-bit coarse time, the issue phase, round
robin with the older-number rule, one committing frame per port and a
settlement flag per port. Every cycle each ring port may raise a request, give
a fate or both. The model keeps an atomic reference that executes each
operation at its issue on the registers as they stand after that cycle's
fates, and it checks every verdict and forward flag, every entry a COMMIT or
MARK writes, the table whenever the pipeline is empty, a single copy of each
source, issue spacing, no overflow of the committing frames or settlement
flags, no settlement before the DEFER that names it, and the verdict bound.

The run is split into three mixes to stay small: the ring ports alone with
both fates, the ring ports with MARK of two sources (which fills the stash),
and ring A with MARK and SCRUB. Together they have 3.9 million states and
took 103 s on 8 threads. Six planted faults were each found within 11 s:
no same-source bypass, no removal of hits that the previous operation
invalidated, no previous-row bypass, no resolution of a DEFER by a fate in
stage 3, no committing-frame comparison, and the round-robin fault below.

The model found one fault of the round robin. With ring A waiting on a
younger number of the source that ring B asks for, a grant to B for the older
number moved the pointer past A to MARK, so a stream of MARKs could pass A
twice. A then waited for its own COMMIT, a MARK, B's COMMIT, B's LOOKUP and a
second MARK, and its verdict came 15 cycles after its request. The model
passes when the pointer moves to A after such a grant.

Eviction is left out, because a fourth source makes the run too large, and
so is the interlink requester. Both are covered by simulation only.

10.3 Directed cases
-------------------

Each counterexample is a directed case, listed below.

=====================================  ========================================
Case                                   Expected result
=====================================  ========================================
``own_port_repeat_before_commit``      a copy repeated on ring A or B 0 to 6
                                       cycles after its good fate (fate 1 to 4
                                       cycles after the verdict) gets DUP with
                                       forward 0
``verdict_bound_older_first_with``     ring A asks for number 101 and ring B
``_marks``                             for 100 of one source, both give a good
                                       fate for their previous frames and MARKs
                                       never stop; every verdict comes within
                                       14 cycles, over 48 relative timings
``own_port_repeat_after_failed_fate``  as the first case with a failed fate:
                                       the repeat gets NEW with forward 0
=====================================  ========================================

The second case failed in 16 of 48 timings, with verdicts after 15 cycles,
until ``tm_dup_arb`` moved its pointer to the held port after such a grant.
It now passes. The first case failed in 4 of 56 timings, with the fate in an
issue cycle and the repeat raised in the same cycle, while the in-flight
comparison left out the own port's committing frame. It passes since stage 1
compares that frame too.

The third case is not a model counterexample. It checks the same timing on
the suppression list, whose writes ``tm_dup_track`` stages for a cycle that
the model does not have. It failed in 4 of 56 timings, forwarding the repeat,
until stage 1 also compared the staged entry.
