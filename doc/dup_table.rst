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
banks of 256 sets by 4 ways and a 16-entry stash in registers. A ring LOOKUP
only reads the table. A ring frame's number enters the table when ``tm_fwd``
reports its fate as good, through a COMMIT that the unit queues itself. MARK
records the frames that the node sends into the ring, and SCRUB removes
entries by age. An interlink frame is final when it is looked up, so its
LOOKUP records the number on both paths itself when it is new.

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
``init_done``          out     the sweep after reset or ``sweep_start`` ended
``sweep_start``        in      one-cycle pulse that restarts the sweep
``cfg_aging``          in      aging limit in coarse units of 2^16 cycles
``cfg_suppress_age``   in      suppression lifetime in units of 1,024 cycles
``cfg_skew_time``      in      skew time in coarse units, 0 disables it
``lk_valid/ready``     in/out  LOOKUP handshake per requester
``lk_src, lk_seq``     in      source MAC and sequence number per requester
``vd_valid``           out     one-cycle verdict pulse per requester
``vd_code``            out     NEW, DUP, STALE or DEFER (``TM_VD_*``)
``vd_forward``         out     the frame may be forwarded on the ring
``vd_gen``             out     generation given to this LOOKUP
``vd_wait_port/gen``   out     frame a DEFER waits for
``fate_valid, ok``     in      fate of a ring requester's latest frame
``settle_*``           out     outcome of a frame for deferred copies
``mk_valid/ready``     in/out  MARK handshake
``mk_src, mk_seq``     in      source and number of a frame sent into the ring
``ev_evict``           out     one-cycle pulse when a live stash entry is evicted
``ev_window_restart``  out     one-cycle pulse per window restart, bit per
                               requester
=====================  ======  ===============================================

Every output is driven from a register except ``lk_ready`` and ``mk_ready``,
which are granted in the cycle of the request. The verdict fields of all three
requesters carry the same value, and ``vd_valid`` selects the one it belongs
to.

3. Storage
==========

3.1 Entry
---------

An entry is 210 bits wide and a RAM row holds 4 entries, way 0 in the low
bits. The fields are listed below.

===========  ========  =======================================================
Field        Bits      Meaning
===========  ========  =======================================================
valid        0         entry in use
src          48:1      source MAC
top          64:49     newest sequence number recorded
rx_a         128:65    bit i: number ``top - i`` received on ring A
rx_b         192:129   bit i: number ``top - i`` received on ring B
seen         209:193   coarse time of the last write that recorded a number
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
            forward to 0. A ring LOOKUP does not write the table. An
            interlink LOOKUP that is NEW writes as MARK does (section 6.5).
COMMIT      Finds or allocates the entry (``top = s``, bits clear), slides the
            window when s is ahead (cleared when by 64 or more), sets the
            requester's bit at the number and refreshes ``seen``. A stale
            number writes nothing, so it does not refresh ``seen`` either.
MARK        As COMMIT, but sets both bits.
SCRUB       Reads set i of both banks and stash slot ``i mod 16``, and clears
            the valid bit of every entry older than ``cfg_aging``.
==========  ===================================================================

A ring frame judged STALE is not waited on and is not committed, even when
its fate is good. Its in-flight register stays until the fate, so that the
settlement is still broadcast, but stage 3 marks it stale and no later compare
matches it. Without this rule a stale copy of a sparse source that was judged
just before the skew time ran out held the number, and the other copy, judged
just after it as a restart, was discarded (section 10.1).

``vd_forward`` is 1 except when s is in the window and the requester's own
bit is set, when the suppression list holds the requester, source and number,
or when the result is STALE. A stale frame is never forwarded, in any mode.

A number that is neither ahead nor in the window is stale only while the
entry is young. When the entry's last refresh is more than
``cfg_skew_time`` + 1 coarse units old (``now - seen > cfg_skew_time + 1``)
and ``cfg_skew_time`` is not 0, the number restarts the window instead: the
LOOKUP returns NEW, and the write that records it sets ``top`` to the number
with only its own bits set and pulses ``ev_window_restart`` for its
requester (bit 0 ring A, bit 1 ring B, bit 2 interlink). A MARK restarts a
window in the same way without a pulse. The coarse unit is 2^16 cycles, and
``seen`` counts coarse units from the end of reset, so the rule takes effect
between ``cfg_skew_time`` + 1 and ``cfg_skew_time`` + 2 units after the
last recorded frame.

The restart is decided again by each write, on the entry as it is then. A
COMMIT therefore restarts a window only if its own LOOKUP was not stale,
because a stale frame queues no COMMIT, and only if no other write refreshed
the entry in between. The age compares 17-bit coarse times, which is exact
while the entry is younger than 2^17 units. With aging on, SCRUB removes
entries long before that. With aging off, an entry idle for more than 2^17
units (about 27 s) can look young again.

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
                window arithmetic, entry age, compare with the deferred
                interlink frame, free ways and the allocation target
3        t + 3  verdict, restart or stale, entry update, row write-back or
                stash write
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
queued it. Otherwise three places are served round robin: ring A, ring B and
the interlink side. The interlink side issues the record write of a settled
interlink frame first, then the interlink LOOKUP and MARK in turn, so the
requester schedule is that of release 1 with MARK alone in that place. SCRUB
takes a phase that none of them wants. When ring A and ring B both request
the same source, the one with the newer number is held back until the other
is taken, and the pointer then moves to the port that was held back, so that
the interlink side cannot pass it twice.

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
good register of its own port, in stage 1. A ring DEFER names the other ring
port. A fate of that frame that arrives in stages 1 to 3 resolves the
verdict instead (DUP if good, NEW if failed). The interlink has no pending
register, and its good register is never used.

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
ignored. The interlink LOOKUP takes the interlink side's place of section
6.1.

``lk_ready[2]`` is asserted in the issue cycle t of the grant, as for the
rings. It stays low while an earlier interlink LOOKUP is in stages 1 to 3,
and while its deferral is open until the settlement, and for a frame settled
to be sent, until its record write has issued. The verdict comes with
``vd_valid[2]`` in cycle t + 4. Its fields mean the following for the
interlink.

============  ================================================================
``vd_code``   Interlink frame
============  ================================================================
NEW           sent to both ring ports, the table recorded the number on both
              paths, as MARK does, in cycle t + 3
DUP           dropped and counted as a duplicate, table unchanged
STALE         dropped and counted as stale, table unchanged
DEFER         held until the settlement named by ``vd_wait_port`` (always 2)
              and ``vd_wait_gen`` (this LOOKUP's ``vd_gen``)
============  ================================================================

``vd_forward`` is 1 for NEW and 0 otherwise. In stage 1 the interlink LOOKUP
takes the set of ring copies of its source and number that are pending in
their in-flight registers and not judged stale. A good fate of one of them in
stage 1 or 2 makes the verdict DUP, and the failed ones leave the set. If the
set is empty at stage 3, the verdict follows the table and NEW writes the
entry. Otherwise it is DEFER, and a register keeps the set, which later fates
reduce in the same way. The first good fate settles the frame with
``settle_ok`` = 1 (drop it and count a duplicate). When every copy of the set
has failed, the frame is settled with ``settle_ok`` = 0 (send it to both ring
ports), and the table records the number on both paths through the interlink
side's place, ahead of the next interlink LOOKUP and MARK. The settlement uses
the ordinary bus (``settle_port`` = 2, ``settle_gen`` = the deferred LOOKUP's
generation), three cycles after the deciding fate at the earliest, and after
the ring settlements that are due in the same cycle. Every deferred
interlink frame is settled exactly once, and never before its DEFER. The
interlink's decision takes the fates up to stage 2 only, so that a fate input
never reaches the RAM write enable. A fate in stage 3 reaches the register
and gives a DEFER followed at once by its settlement.

While an interlink frame is deferred, or settled to be sent and not yet
recorded, a ring LOOKUP of the same source and number gets DUP with
``vd_forward`` = 0, because the number is then taken either by a ring copy
that was pending or by the interlink frame. The compare is made in stage 2,
where a deferral decided by the operation just ahead is already in the
register.

The interlink waits for every ring copy in flight, not for one of them. With
ring B's copy pending and ring A's copy deferred on it, an interlink frame
that waited for ring A alone was sent when A failed, while B's good copy was
delivered as well.

6.6 Sweep restart
-----------------

A one-cycle pulse on ``sweep_start`` (given after an accepted mode change)
lowers ``init_done`` in the next cycle and writes all 256 rows of both banks
to zero again, one row per cycle, and ``init_done`` rises 256 cycles after the
pulse. The stash valid bits are held clear during the sweep. Operations
already issued finish and return their verdicts, but their row writes lose
against the sweep's. The COMMIT queue, the committing registers and the
suppression list are cleared. The frames still in flight keep their
in-flight registers, so their fates are settled, but they are never
committed, and a deferred interlink frame is settled but not recorded. No
operation is taken in the cycle of the pulse itself, and no LOOKUP or MARK
is accepted until ``init_done``, so a request presented with the pulse is
judged against the swept table.

7. Aging
========

The coarse time advances every 2^16 cycles and the last-seen field is 17 bits
wide. It runs on through a sweep restart. When ``cfg_aging`` (N) is not 0, a SCRUB walk of the 256 sets starts at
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

The figures are listed below.

=============================================  ===============================
Figure                                         Value
=============================================  ===============================
issue spacing                                  2 cycles minimum
acceptance (``lk_ready``) to ``vd_valid``      4 cycles
ring request to ``vd_valid``, worst case       13 cycles
interlink request to ``vd_valid``, worst case  15 cycles, no deferral open
fate to ring settlement                        2 to 4 cycles
deciding fate to interlink settlement          3 to 5 cycles
fate to COMMIT issue                           1 to 6 cycles
interlink settlement to its record write       at most 9 cycles
reset release or ``sweep_start`` to            256 cycles
``init_done``
=============================================  ===============================

A ring request may wait one cycle for the issue phase and then lose at most
four issue phases: two queued COMMITs, the other ring and the interlink side.
The interlink LOOKUP shares that place with MARK and the record write, and
the interlink never queues a COMMIT, so the bound is that of release 1, 13
cycles, within the 14 of the contract. The ring verdict therefore keeps its
place in the ring latency budget of 48 cycles (the top's latency tests
measure 32 and 34 cycles). An interlink request loses at most five phases:
two COMMITs, both rings and a MARK that has the turn. Its bound only matters
for throughput, because every interlink-to-ring path is store and forward.

9. Verification
===============

The unit testbench in ``dv/tests/dup_table`` drives the pins as ``tm_fwd``
does and checks every verdict against the model in ``dv/model/dup_model.py``.
The bound checker ``dv/checkers/tm_dup_table_chk.sv`` asserts the handshakes,
one ring verdict per accepted LOOKUP within 14 cycles, issue spacing, a DEFER
before the settlement it names, that a STALE verdict never forwards, and a
single valid copy of each source among the ways and the stash that an
operation reads. ``tm_dup_once_chk`` asserts that only an interlink LOOKUP
that is NEW writes the table, and that each source and number is delivered or
injected at most once. A delivery is a ring NEW verdict with a good fate or a
ring DEFER whose named frame failed, and an injection is an interlink NEW
verdict or an interlink DEFER settled with ``settle_ok`` = 0. The checker
starts afresh at ``sweep_start``. ``tm_cover_dup_table`` covers each
interlink verdict, both settlements of an interlink deferral, a window
restart by a ring COMMIT and by the interlink, a stale drop and a sweep
started while a LOOKUP waits.

The parameters ``SETS``, ``WAYS``, ``STASH`` and ``WIN`` (256, 4, 16 and 64
as shipped) build a small table for the formal proofs, which are listed in the
Formal proofs datasheet. The ``dup_table`` proof drives the interlink
requester beside both rings. It asserts at most one delivery or injection of
the watched source and number and that a STALE verdict never forwards, the
same properties that ``tm_dup_once_chk`` and ``tm_dup_table_chk`` assert in
simulation. With the interlink it is bounded at 19 cycles, down from 22,
because each step took about twice as long as the one before, and step 19
alone took about 5 minutes on a loaded machine.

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

Two more runs follow the ring source. In the interlink run one copy of a ring
number also arrives from the interlink, intact, in number order and within
the same skew bound as the ring copies, so that one key can be in flight on
A, B and the interlink at once while A and B are corrupted in any order. The
interlink LOOKUP, the table's deferred-frame register, its record write in
the MARK place and the interlink settlement are separate steps, and an
injection counts as a delivery of the number. In the skew run the entry's
age is young, at the edge (the unit in which either verdict is allowed) or
old. It leaves young only when every copy sent so far has arrived and been
committed, because the skew time is above the A/B skew and far above a
frame, and it may become old at any step after that. A source seen rarely
then comes back far behind the window. A copy judged stale at the edge counts
as lost, and every other intact copy must be delivered once.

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

The four runs have 16.1 million states together and took 160 s on 8
threads. They pass with the choices below, each a constant of the model. With
any of them set the other way the model fails, and each counterexample is a
directed case of section 10.3.

==============  ===============================================================
Constant        Counterexample when false
==============  ===============================================================
``IL_ALL``      ring B's copy is NEW and pending, ring A's copy is deferred on
                it, the interlink frame waits for A only (7 steps). A fails,
                so the interlink frame is injected, and B's good copy is
                delivered as well
``IL_CMP``      ring A's copy is pending, the interlink frame is deferred on
                it, A fails and the frame is injected, and ring B's copy,
                looked up before the record write, is NEW and delivered
                (6 steps)
``NO_STALE``    a sparse source's copy on A is judged stale at the edge and
                its fate is good. Its COMMIT is queued, the entry ages, and
                B's copy, which would restart the window, matches the
                committing frame and is a duplicate. The number is never
                delivered (13 steps)
``OWN_GOOD``    ring A's copy is NEW and forwarded, its COMMIT is queued, and
                the same copy comes round to ring A and is NEW and forwarded
                again (3 steps)
==============  ===============================================================

The last case was found in release 1, when the comparison was limited to the
other requesters, as the first contract stated it. 
Four limits were taken as assumptions, not as faults. The table's top and
every queued COMMIT stay within half the number space of the newest ring
number, which 16-bit numbers break only after 32,768 frames lost in a row,
and so does a settled interlink frame until its record write. A copy that the
node sent in comes back before its source has moved half the number space
on. Each requester's COMMIT issues and its settlement is broadcast before its
next fate, which the pipeline model shows for ring A and B. The forwarding
unit can hold one deferred frame per port at a time, the interlink included.
The interlink run has one interlink copy, the skew run has no copy that comes
round the ring, and only the ring source ages, to keep the runs small.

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

The run is split into mixes to stay small: the ring ports with MARK of two
sources (which fills the stash), ring A with MARK and SCRUB, and the ring
ports with the interlink of section 6.5 and both fates. Release 1 also ran
the ring ports alone, which is now the part of the interlink mix without an
interlink request. In release 1 the three mixes had 3.9 million states and
took 103 s on 8 threads, and six planted faults were each found within 11 s:
no same-source bypass, no removal of hits that the previous operation
invalidated, no previous-row bypass, no resolution of a DEFER by a fate in
stage 3, no committing-frame comparison, and the round-robin fault below.

The model found one fault of the round robin. With ring A waiting on a
younger number of the source that ring B asks for, a grant to B for the older
number moved the pointer past A to MARK, so a stream of MARKs could pass A
twice. A then waited for its own COMMIT, a MARK, B's COMMIT, B's LOOKUP and a
second MARK, and its verdict came 15 cycles after its request. The model
passes when the pointer moves to A after such a grant.

A fourth mix adds the interlink requester to both ring ports, with the
interlink side's place, the one-LOOKUP-at-a-time gate, the mask of ring
copies taken in stage 1 and reduced by fates up to stage 2, the NEW write in
stage 3 with its same-source bypass, the deferred-frame register, the record
write and the interlink settlement. The atomic reference defers an interlink
LOOKUP at its issue and writes the number when the last awaited copy fails,
and a ring LOOKUP that finds the deferred frame there is a duplicate. The
model also checks that an interlink settlement comes after its verdict, and
that one is broadcast for every deferral. The interlink asks for number 0
only, and the mix has no MARK, so the turn between the interlink LOOKUP and
MARK is not modelled. The stale rule enters as a STALE verdict that never
forwards. Numbers 0 and 1 in a window of 2 never fall behind the window, so
the skew-time rule and stale ring frames are left to the message model and
simulation, and so is eviction, because a fourth source makes the run too
large.

The interlink mix puts ring A, ring B and the interlink on number 0 of
source 0, with every fate of A and B. Alone it has 612,853 states and took
145 s on 8 threads shared with other jobs (load about 18). The three mixes
together have 4.2 million states and pass. That run took 1,166 s, but the
machine's load average was 18 to 29 at the time and the run got 1,155 s of
processor time in all, so it held about one core. On 8 free cores it would
take about 2.5 minutes, which was not measured. Two faults planted in the
interlink mix were found at once: ring LOOKUPs that ignore the deferred
interlink frame (161 states), and an interlink that waits for ring A's copy
alone when both are in flight (572 states).

Building the interlink mix brought out two points of the reference that the
RTL fixes by its timing and that the datasheet states in section 6.5. A
deferral settled by a fate in the interlink LOOKUP's stage 3 is a DEFER
followed by a settlement, not a NEW, and the number is written by the record
write after any COMMIT issued in between, so the reference writes it then
and not at the fate. The table may differ from the reference while a
deferred interlink frame is registered, and the record write is checked
against the reference entry like a MARK.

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

The message model's release-3 counterexamples and the interlink, stale,
skew-time and sweep cases are in ``test_dup_interlink.py``. Each step waits
until the verdict is out, and the expected verdicts, interlink settlements and
window restarts come from the atomic model. They are listed below.

=========================================  ====================================
Case                                       Expected result
=========================================  ====================================
``interlink_waits_for_both_ring_copies``   ``IL_ALL``: B pending, A deferred on
                                           it, interlink deferred, A fails.
                                           Settled with ``settle_ok`` = 1 when
                                           B is good and 0 when B fails
``ring_copy_behind_deferred_interlink``    ``IL_CMP``: a ring B copy looked up
                                           0 to 8 cycles around A's failed
                                           fate gets DUP with forward 0
``stale_copy_never_waited_on``             ``NO_STALE``: A's copy judged stale
                                           40 cycles before the skew time runs
                                           out, B's copy 40 to 43 cycles after
                                           it, in the cycle of A's good fate
                                           or later, is NEW and restarts the
                                           window on B
``interlink_new_then_ring_copies``         interlink NEW, then both ring copies
                                           DUP with forward 0
``interlink_duplicate_of_committed_copy``  interlink DUP behind a committed and
                                           behind a queued ring copy
``interlink_deferred_then_dropped``        DEFER, A good, settled with 1
``interlink_deferred_then_sent``           DEFER, A failed, settled with 0,
                                           B's copy before the record write and
                                           A's later copy DUP with forward 0
``interlink_and_ring_stale``               STALE with forward 0 on B and the
                                           interlink, and the stale copy does
                                           not refresh or commit
``sparse_source_every_40000``              skew time 1: three jumps of 40,000
                                           numbers after 4 units restart the
                                           window on A each time, B's copy is a
                                           duplicate, a copy 100 numbers behind
                                           is STALE, and an interlink jump
                                           restarts it on bit 2
``skew_time_zero_disables_restart``        the same jump is STALE
``sweep_start_in_traffic``                 a LOOKUP in stage 1 at the pulse
                                           gets its verdict, one raised after
                                           it waits for ``init_done`` (256
                                           cycles), and neither the old entry
                                           nor the COMMIT of a frame looked up
                                           before the pulse survives
=========================================  ====================================

Three faults were planted in a copy of the RTL to show that these cases can
fail. Ring LOOKUPs that ignore the deferred interlink frame failed
``interlink_deferred_then_sent`` and ``ring_copy_behind_deferred_interlink``,
and ``tm_dup_once_chk`` reported the double injection and delivery. An
interlink that waits for the lowest pending port only failed
``interlink_waits_for_both_ring_copies``. A good fate of a stale frame that
still queues a COMMIT failed ``stale_copy_never_waited_on`` and
``sweep_start_in_traffic``. A first version of the stale case, with B's
LOOKUP 80 cycles after A's fate, passed against that fault, so B's request
now meets A's fate.
