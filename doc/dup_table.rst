.. =============================================================================
.. dup_table.rst : duplicate-discard table and its lookup pipeline
.. =============================================================================

###############
Duplicate table
###############

1. Design
=========

``tm_dup_table`` decides for every ring frame whether its source and sequence
number have been seen before. It holds 2,048 entries in two single-port RAM
banks of 256 sets by 4 ways and a 16-entry stash in registers. A ring LOOKUP
only reads the table. A ring frame's number enters the table when ``tm_fwd``
reports its fate as good, through a COMMIT that the unit queues itself. MARK
records the frames that the node sends into the ring, and SCRUB removes
entries by age. An interlink frame is final when it is looked up, so its
LOOKUP records the number on both paths itself when it is new. In DANP the
LAN ports' frames are looked up at their end and are final too, so such a
LOOKUP records its own path when it is new.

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
``lk_final``           in      the LOOKUP is final at issue and no fate follows
                               (bit 2 always 1)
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

Each bank has its own set index, a linear function of the 48 address bits
over GF(2). Bit i of the index of bank b is the XOR of the address bits that
are set in the mask ``HASHb_MASKS[48*i+:48]``, where ``src[47:40]`` is the
first address byte on the wire, as in ``OWN_MAC``. Each index bit takes 17 to
22 address bits, which is a tree of five XOR levels. The masks are in
``rtl/include/tm_dup_hash.vh``, which ``rtl/decide/dup_hash_gen.py`` generates
and checks (section 3.3). That file specifies the hash for the models and
testbenches too, and it must not be edited by hand.

A source may live in the 4 ways of its bank 0 set, the 4 ways of its bank 1
set or any of the 16 stash slots, and never in two places at once.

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

3.3 Capacity
------------

The sources held are those with an entry in the table, recorded by a COMMIT,
MARK or final LOOKUP and not yet removed by SCRUB, eviction, a sweep or a
reset. A new source finds a free way in its bank 0 set when fewer than 4 of
the sources held share that set index, and likewise in bank 1. No source is
therefore evicted, and none goes to the stash, while in bank 0 or in bank 1
no set index is shared by more than 4 of the sources held, a new source
included.

The masks meet this rule for the address layouts below. Consider a population
of addresses that are equal outside k free bits and take every value there.
A bank whose columns at the free bits have rank r over GF(2) puts exactly
2^(k - r) of them into each of 2^r sets, and any part of the population puts
no more. The generator proves the ranks in the table below for every position
of the fields, and ``dup_hash_gen.py --check`` repeats the proof on the
committed file.

====  ==============================================  ======  ================
Bank  Free address bits                               Rank    Sources per set
====  ==============================================  ======  ================
0     any 8 consecutive bits                          8       1 of 256
0     two separate fields of 5 consecutive bits       8       4 of 1,024
0     two separate fields of 4 consecutive bits       7 or 8  at most 2 of 256
1     any 8 consecutive bits                          8       1 of 256
1     two 4-bit fields that start at multiples of 4   8       1 of 256
both  the 16 index bits of both banks together        16
====  ==============================================  ======  ================

The table therefore holds without eviction any set of up to 1,024 sources
whose addresses are equal outside two separate fields of at most 5
consecutive bits each, at any bit positions. Adjacent fields are included, so
this covers any run of 10 bits. Input of this kind (02-00-00-00-xx-yy with xx
and yy below 32, for example) fills every bank 0 set with exactly 4 sources.
Because the two banks together have full rank, the pair of set indexes of a
random address is uniform over all 65,536 pairs.

For other populations the stash takes the sources whose two sets are full,
and a source is evicted only when the stash is full too. In 10,000 random
populations of 1,024 distinct addresses, each address recorded once by the
allocation rule of section 3.2 (``dup_hash_gen.py --measure 10000 --seed
2``), 3 populations placed one source in the stash and none evicted. A source
that is evicted loses its window, so a later copy of one of its numbers is
judged new.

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
            clear, STALE when s is behind the window. A NEW result then becomes
            DUP when a frame with the same source and number is good but not
            yet committed, or DEFER when another requester's such frame is
            still pending. A good frame of the same port also sets forward to
            0. A LOOKUP that is not final does not write the table. A final
            LOOKUP that is NEW writes the table, the interlink's as MARK does
            (section 6.5) and a LAN port's as its COMMIT would (section 6.2).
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

A number that is neither ahead nor in the window is stale only while the entry
is young. When the entry's last refresh is more than ``cfg_skew_time`` + 1
coarse units old (``now - seen > cfg_skew_time + 1``) and ``cfg_skew_time`` is
not 0, the number restarts the window instead. The LOOKUP returns NEW, and the
write that records it sets ``top`` to the number with only its own bits set
and pulses ``ev_window_restart`` for its requester (bit 0 ring A, bit 1 ring
B, bit 2 interlink). A MARK restarts a window in the same way without a pulse.
The coarse unit is 2^16 cycles, and ``seen`` counts coarse units from the end
of reset, so the rule takes effect between ``cfg_skew_time`` + 1 and
``cfg_skew_time`` + 2 units after the last recorded frame.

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
issue    t      hashes, arbitration, index select, RAM read of both
                candidate rows
1        t + 1  compare of the 8 ways and 16 stash slots with the source,
                compare with the in-flight, committing and suppression
                registers, test whether the operation in stage 3 writes the
                same source
2        t + 2  previous row write applied to the rows read, entry select,
                window arithmetic, entry age, compare with the held
                interlink frames, free ways and the allocation target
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

In the issue cycle the set indexes of every LOOKUP requester's source, and
of the source that a COMMIT, record write or MARK would write, are formed in
parallel with arbitration. The grant then selects one pair of indexes for the
RAM address. The XOR trees are kept off the path from the ring ports'
``lk_seq`` through the older-number compare and the grant, which is the
longest path to the RAM address.

6. Requesters
=============

6.1 Arbitration
---------------

In each issue phase a ring LOOKUP that has waited 6 cycles goes first. If
the same-source rule below holds it back, the other ring port goes in its
place, and if both ring ports have waited that long, the round-robin order
decides. Otherwise a queued COMMIT goes first, in the order of the fates that
queued it. Otherwise three places are served round robin: ring A, ring B and
the interlink side. The interlink side issues the record writes of settled
interlink frames first, in settlement order, then the interlink LOOKUP and
MARK in turn. The pointer stays on the interlink side after a record write,
and after a MARK while an interlink LOOKUP waits. SCRUB takes a phase that
none of them wants. When ring A and ring B both request the same source, the
one with the newer number is held back until the other is taken, and the
pointer then moves to the port that was held back, so that the interlink side
cannot pass it twice.

The 6-cycle rule keeps the verdict bound when fates follow their verdicts
closely. Without it, ring A could lose its own COMMIT, ring B's LOOKUP, two
COMMITs of ring B, a MARK and ring B's held-back older number, and its
verdict came 17 cycles after its request.

Two requesters' copies of one number are judged in arrival order (the cycle
``lk_valid`` rises) unless the later one arrives within the earlier one's
longest wait for issue, which the interface specification, section 6.1, states
as a window. A ring request waits at most one cycle for the issue phase and
three phases for COMMITs and the other places. Once it has waited 6 cycles it
goes first, or right after the port that holds it back, so it is issued within
9 cycles. In DANP, with no COMMITs and the next request after the verdict, it
is issued within 5 cycles. An interlink request can wait behind
``TM_IL_DEFER`` record writes and a MARK in its own place, and COMMITs and
ring LOOKUPs of 6 cycles can pass each of them. At the fastest fates the ring
contract allows (a fate one cycle after its verdict, the next request with
it), an exhaustive search of the arbiter's states
(``dv/formal/dup_arb_wait.py``) gives 85 cycles.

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

A final LOOKUP (``lk_final`` set) loads no in-flight register, and no fate
follows it. The interlink's LOOKUPs are always final, and in DANP the
forwarding unit issues every LAN-port LOOKUP at the frame's end with its FCS
result known, with ``lk_final`` set. A NEW verdict of a final ring LOOKUP
records the requester's path in stage 3 as a COMMIT would, with the same
window restart and ``ev_window_restart`` pulse, and like the interlink's it
takes the fates up to stage 2 only. Final ring LOOKUPs are used only in DANP,
where no ring LOOKUP is pending, so one is never DEFER. A port with final
LOOKUPs presents its next LOOKUP in the cycle after the verdict at the
earliest, not in the cycle after the grant. A port therefore has at most one
LOOKUP in the pipeline, and with verdicts within 9 cycles (section 8) it
keeps up with the 21 cycles of a 64-byte frame.

6.3 Settlements
---------------

Each fate is broadcast once on ``settle_*``, at the earliest two cycles after
the fate, one per cycle and the lowest port first. The settlements of
interlink deferrals (section 6.5) follow those of the ring ports that are due
in the same cycle, the lowest slot first, in whatever order their deciding
fates arrive. A DEFER is decided in stage 3 only when the fate has not yet
arrived, so it leaves at least one cycle before the settlement of the frame
it names.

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
rings. It stays low only while ``TM_IL_DEFER`` (4) interlink frames are held,
counting the interlink LOOKUPs in stages 1 to 3, which may still defer, so
that every deferral finds a slot. A deferred frame does not stop the LOOKUP of
later interlink frames. As a ring port does, the interlink presents its next
LOOKUP after the verdict of the previous one. The verdict comes with
``vd_valid[2]`` in cycle t + 4. The meaning of its fields for the interlink is
listed below.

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
entry. Otherwise it is DEFER, and the frame takes one of ``TM_IL_DEFER``
slots, which keeps the set and which later fates reduce in the same way. The
first good fate settles the frame with ``settle_ok`` = 1 (drop it and count a
duplicate). When every copy of the set has failed, the frame is settled with
``settle_ok`` = 0 (send it to both ring ports). The settlement uses the
ordinary bus (``settle_port`` = 2, ``settle_gen`` = the deferred LOOKUP's
generation), three to five cycles after the deciding fate. The slots settle
independently, in the order of their deciding fates, and every deferred frame
is settled exactly once, and never before its DEFER. The interlink's decision
takes the fates up to stage 2 only, so that a fate input never reaches the
RAM write enable. A fate in stage 3 reaches the slot and gives a DEFER
followed at once by its settlement.

A frame settled to be sent keeps its slot until the table has recorded its
number on both paths. These record writes are issued through the interlink
side's place in settlement order, ahead of later interlink LOOKUPs and MARKs.
A slot is freed when its frame is dropped, in the cycle of its settlement, or
when its record write is issued. An interlink request held back by
``lk_ready[2]`` arrives, as the interface specification, section 6.1, defines
it, once fewer than four slots wait for their settlements, so the record
writes still owed then lie within the interlink window of section 6.1.

While a slot holds an interlink frame that waits for fates, or one settled
to be sent and not yet recorded, a LOOKUP of the same source and number gets
DUP with ``vd_forward`` = 0. For a ring LOOKUP the number is then taken either
by a ring copy that was pending or by the interlink frame, and a second
interlink frame of the number is a duplicate of the first.

A good fate that drops the interlink frame ends the frame's hold on the
number at once, although the slot is kept until the settlement goes out. A
LOOKUP issued in the cycle of that fate or later is judged as if no interlink
frame had come, against the good ring copy, so a copy from the other ring
port is DUP with the forward flag of section 4. A LOOKUP issued before the
fate still gets DUP with ``vd_forward`` = 0.

The compare is made in stage 2 against every slot, where a deferral decided
by the operation just ahead is already in its slot. A slot is skipped there
when its good fate came in the LOOKUP's issue cycle or earlier. The flag for
this is the slot's taken flag delayed by one cycle, so the compare stays on
registers.

The interlink generation (``vd_gen[2]``) wraps after 16 LOOKUPs, and a
deferral can stay open for longer than 16 interlink frames behind a long ring
frame. Each interlink LOOKUP therefore takes the next generation that no
unsettled slot and no interlink LOOKUP in stages 1 to 3 holds. At most three
are held at an issue, so one of the next four generations is always free.

Each ring port holds at most one pending frame, so at most two slots wait for
fates at once. The other slots serve frames settled in the few cycles before,
whose record writes are still owed, and the limit of ``TM_IL_DEFER`` is a
safeguard that the interlink does not reach in normal operation.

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
committed. Every open interlink deferral, including one that an interlink
LOOKUP issued before the pulse makes after it, is settled exactly once but
not recorded, and no longer answers compares. The record writes owed at the
pulse are dropped. No operation is taken in the cycle of the pulse itself,
and no LOOKUP or MARK is accepted until ``init_done``, so a request presented
with the pulse is judged against the swept table. A reset drops the
deferrals with everything else, and no settlement follows it.

7. Aging
========

The coarse time advances every 2^16 cycles and the last-seen field is 17 bits
wide. The coarse time runs on through a sweep restart. When ``cfg_aging`` (N)
is not 0, a SCRUB walk of the 256 sets starts at each advance. An entry is
removed when its age in coarse units is greater than N. For an entry refreshed
in cycle T (the COMMIT or MARK write, at most 10 cycles after its fate in
release 1), the bounds are:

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

The figures are listed below. The request bounds count from the request's
arrival as the interface specification, section 6.1, defines it.

=============================================  ===============================
Figure                                         Value
=============================================  ===============================
issue spacing                                  2 cycles minimum
acceptance (``lk_ready``) to ``vd_valid``      4 cycles
ring request to ``vd_valid``, worst case       13 cycles (DANP: 9 cycles)
interlink request to ``vd_valid``, worst case  89 cycles
fate to ring settlement                        2 to 4 cycles
deciding fate to interlink settlement          3 to 5 cycles
fate to COMMIT issue                           1 to 6 cycles
interlink settlement to its record write       at most 85 cycles
reset release or ``sweep_start`` to            256 cycles
``init_done``
=============================================  ===============================

A ring request is issued within 9 cycles (section 6.1), so its verdict comes
within 13 cycles in DANH and the HSR modes, within the 14 of the contract. The
ring verdict therefore keeps its place in the ring latency budget of 48 cycles
(the top's latency tests measure 32 and 34 cycles). In DANP a request is
issued within 5 cycles and its verdict comes within 9. An interlink request is
issued within 85 cycles, so its verdict comes within 89. That bound only
matters for throughput, because every interlink-to-ring path is store and
forward. The search lets ``TM_IL_DEFER`` record writes be owed at once, more
than the two waiting slots of section 6.5 can leave, and both rings return
fates one cycle after their verdicts for many frames in a row, so traffic
stays far below it. A record write waits for the interlink side's place at
most as long as an interlink LOOKUP. The fate-to-COMMIT bound was found by the
same search.

9. Verification
===============

The unit testbench in ``dv/tests/dup_table`` drives the pins as ``tm_fwd``
does and checks every verdict against the model in ``dv/model/dup_model.py``.
The model reads its set indexes from ``tm_dup_hash.vh`` and never holds a
copy of the hash. The bench model and the RTL have one writer, so a rule read
the same wrong way in both would not be found there. The Murphi models and the top-level
tests are the independent checks.

The bound checker ``dv/checkers/tm_dup_table_chk.sv`` asserts the rules below.

* The handshakes hold, and every accepted ring LOOKUP gets one verdict within
  14 cycles.
* The windows of section 6.1 hold. A ring request is issued within 9 cycles of
  its arrival, a final ring request within 5 and an interlink request within
  85.
* Issues keep their spacing.
* A DEFER comes before the settlement it names.
* A STALE verdict never forwards.
* The ways and the stash that an operation reads hold a single valid copy of
  each source.
* Every valid entry of a row written to a bank lies at the set index of its
  source, computed from ``tm_dup_hash.vh``.
* Every issue other than SCRUB reads both banks at the set indexes of the
  issued source, which covers the index select of section 5.
* No fate follows a final LOOKUP, a final ring LOOKUP is never DEFER, and the
  next request comes after the verdict.

``tm_dup_once_chk`` asserts that only a final LOOKUP that is NEW writes the
table besides COMMIT, MARK and SCRUB, and that each source and number is
delivered or injected at most once. A delivery is a ring NEW verdict with a
good fate, a final ring NEW verdict, or a ring DEFER whose named frame failed.
An injection is an interlink NEW verdict or an interlink DEFER settled with
``settle_ok`` = 0. The checker also asserts that at most ``TM_IL_DEFER``
interlink deferrals are open, that no two share a generation, and that every
interlink settlement names an open deferral. It starts afresh at
``sweep_start`` and follows the deferrals open at the pulse to their
settlements. ``tm_cover_dup_table`` covers each interlink verdict, both
settlements of an interlink deferral, two deferrals open at once, a settlement
while an older deferral is still open, a final ring LOOKUP and its write, a
window restart by a ring COMMIT and by the interlink, a stale drop and a sweep
started while a LOOKUP waits.

The tests of the changes in sections 6.1, 6.2 and 6.5 are listed below. Each
step of the deferral and DANP cases waits until the verdict is out, and the
expected verdicts and interlink settlements come from the atomic model.

============================================  ========================================
Test                                          Content
============================================  ========================================
``deferrals_settled_in_every_order``          two interlink frames wait on ring A's
                                              and ring B's copies, a third is judged
                                              and a repeat of a held number is DUP
                                              meanwhile, and the ring fates, each good
                                              or failed, come A first, B first or
                                              together
``same_number_twice_from_interlink``          a second interlink frame of a held
                                              number 0 to 8 cycles after the deciding
                                              fate, good or failed, is DUP
``ring_copies_against_held_frames``           ring B copies of a deferred number and
                                              of one settled to be sent, 0 to 6 cycles
                                              after the fate, are DUP with forward 0
``generation_skips_open_deferral``            20 interlink frames judged while a
                                              deferral is open skip its generation
``ring_copy_forwarded_after_dropping_fate``   ring B copies raised 4 cycles before
                                              to 10 cycles after the good fate that
                                              drops a deferred interlink frame, in
                                              both phases, are DUP, forwarded when
                                              issued in or after the fate's cycle,
                                              and a copy that has waited 6 cycles
                                              goes ahead of A's COMMIT 2 cycles after
                                              the fate and is forwarded
``sweep_with_deferrals_open``                 a sweep with two deferrals open settles
                                              each once and records nothing
``sweep_with_record_owed``                    a sweep 0 to 6 cycles after the fate
                                              that settles a deferral to be sent
``deferral_after_sweep_while_old_waits``      a deferral from before a sweep still
                                              waits on its ring copy, good or failed,
                                              when a new interlink frame defers on
                                              another copy: each is settled by its own
                                              copy
``reset_with_deferrals_open``                 a reset with two deferrals open is
                                              followed by no settlement
``final_lookups_both_rings``                  DANP copies from both rings in one cycle
                                              across the number wrap and a stale one
``final_lookups_around_sweep``                a DANP LOOKUP in the pipeline and one
                                              waiting at a sweep
``danp_final_line_rate``                      both LANs at the 64-byte frame rate with
                                              final LOOKUPs, losses, a skew of up to
                                              24 frames and none, MARKs, the window
                                              sliding and wrapping (bench, 2 seeds)
``danp_final_with_scrub``                     the same for two SCRUB walks with aging
                                              on (bench)
``verdict_bound_fast_fates``                  (``dup_smoke``) ring A waits while ring
                                              B gives fates one cycle after its
                                              verdicts and asks for an older number of
                                              A's source, and every verdict comes
                                              within 14 cycles over 40 timings
============================================  ========================================

The other tests of ``dup_table`` run scenarios of the bench against the
same model, and are listed below. The tests that place the directed cases of
the models are given in section 10.3.

=====================================  ===============================================
Test                                   Content
=====================================  ===============================================
``many_sources_no_eviction``           1,024 sources with two numbers each on both
                                       rings, 3 % of copies corrupted and 2 % long,
                                       and no eviction (3 seeds)
``grid_sources_line_rate``             256 sources 02-00-00-00-0x-0y, 4,000 numbers
                                       in random source order at the 64-byte frame
                                       rate, ring B 12 frames behind, no eviction
``field_layouts_no_eviction``          1,024 sources 02-00-00-00-xx-yy (xx and yy
                                       below 32) and 11 other layouts of two 5-bit
                                       fields, one number on ring A, then on ring
                                       B, no eviction
``nibble_fields_no_eviction``          4 layouts of two 4-bit fields on nibble
                                       boundaries, as above
``churn_hot_sets``                     a hot pair of sets overflows the stash while
                                       background traffic runs (2 seeds)
``random_traffic``                     mixed traffic with skew, corruption, long
                                       frames and MARKs (4 seeds)
``same_cycle_copies``                  both copies of a number in one cycle with every
                                       pair of fates, two numbers in one cycle, also
                                       across the wrap, and a new source beside a
                                       pending MARK
``skew_63_64_early_corrupt``           the late copy of s beside the early s + 63 or
                                       s + 64, many early copies failed, either ring
                                       early
``skew_beyond_window``                 the late copy of s one frame after the early
                                       s + 64, either ring early
``sequence_wrap``                      140 numbers of one source through the wrap on
                                       both rings, the late ring 41 to 43 frames
                                       behind, about 30 % of fates failed (3 seeds)
``corrupt_sequence_ahead``             a copy whose number was corrupted far ahead and
                                       whose FCS failed
``suppression_list``                   a second pass of a corrupted frame on the same
                                       port, expiry and a full list
``mark_returns_late``                  200 MARKs of one source, then LOOKUPs on both
                                       rings inside the window (DUP) and behind it
                                       (STALE), none forwarded
``fate_races_lookup``                  the first copy fails and the second is asked
                                       for before, at and after that fate, for 64- and
                                       1,522-byte frames
``reset_in_traffic``                   a reset in mixed traffic, requests raised
                                       during the sweep and in the first cycle after
                                       it, and a second reset (2 seeds)
``aging_with_live_traffic``            idle sources age out between the bounds while
                                       live sources stay
``churn_by_aging``                     a full population leaves by aging and a new one
                                       takes its place
``stash_eviction_order``               a full stash evicts the slots with the oldest
                                       last-seen time first, so the refreshed slots
                                       are kept and six new sources evict slots 8 to
                                       13 in turn (2 seeds)
``scrub_walk_keeps_stash``             both rings probe a full stash of young entries
                                       back to back through a SCRUB walk, and every
                                       probe is DUP
``sweep_start_with_request_waiting``   a sweep started in the cycle a LOOKUP is
                                       presented, after which the request is judged
                                       against the empty table
=====================================  ===============================================

Faults planted in copies of the RTL showed that these cases can fail. An
interlink LOOKUP that ignores the held frames failed
``same_number_twice_from_interlink``, an interlink generation counted without
the skip failed ``generation_skips_open_deferral``, and a final ring NEW
verdict that does not write failed ``final_lookups_both_rings``, where
``tm_dup_once_chk`` reported the double deliveries. The arbiter without the
6-cycle rule gave verdicts after 16 cycles in 8 of the 40 timings of
``verdict_bound_fast_fates``. The bench self-check adds a stand-in fault in
which a final LOOKUP records nothing, and the DANP scenario reports it.

The ``dup_table`` suite alone, run on Verilator (``make cov-dup_table``),
covers all 540 lines of the unit and 223 of its 226 branches (98.7 %). One of
the branches missed compares an interlink LOOKUP in stages 1 to 3 with the
next generation, which the interlink never reaches while it asks only after
each verdict. The other two apply a SCRUB's removals in each bank to the
rows that the next operation read.

The parameters ``SETS``, ``WAYS``, ``STASH`` and ``WIN`` (256, 4, 16 and 64
as shipped) build a small table for the formal proofs, which are listed in the
Formal proofs datasheet. The ``dup_table`` proof drives either the interlink
requester beside both rings, with several of its deferrals open, or both
rings in DANP with final LOOKUPs, chosen by an input held for the run. It
asserts at most one delivery or injection of the watched source and number
and that a STALE verdict never forwards, the same properties that
``tm_dup_once_chk`` and ``tm_dup_table_chk`` assert in simulation. It is
bounded at 19 cycles. A planted assertion that no deferral is loaded while a
slot is held failed at step 16, and one that no DANP frame is delivered
failed at step 9, so both behaviours are reached within the bound.

The Murphi model ``dv/murphi/dup_protocol.m`` checks the contract at message
level. It holds the frames of one ring source and of one source the node sends
in, corruption, skew, the commit queue, settlements and suppression. The model
``dv/murphi/dup_pipeline.m`` checks this pipeline cycle by cycle against an
atomic reference. It holds the issue phase, the three stages, the
previous-write bypass, allocation into either bank and the stash, SCRUB, and
fates that arrive in every stage. ``make model`` runs both, and section 10
gives their results with the changes of sections 6.1, 6.2 and 6.5. The
directed cases that the models gave are listed in section 10.3 with the test
that places each. The release-1 cases are in ``dv/tests/dup_smoke``, the
others in ``dv/tests/dup_table``, and two DANP cases are not placed.

10. Model results
=================

10.1 Message model
------------------

The message model takes 3-bit numbers, a window of 2 numbers and a skew
bound of 2 frames, ports A and B, and a ring source that runs at most 3
numbers ahead of its oldest open one. Every copy may be lost or end with
either fate, one copy of the run comes round the ring a second time on
ring A, where it arrived, and frames arrive short, so that a fate, a COMMIT
and a settlement can each come before or after any other operation. The
model treats both ports alike, so the returning copy is taken on A only. A
second run follows a source that the node sends in, with the node's numbers
skipping one, so that copies come back both inside and behind the window. A
LOOKUP, a MARK, a COMMIT, a returned verdict, a fate and a settlement are
separate steps in any order, except that a LOOKUP or MARK can pass a queued
COMMIT only in the cycle that the COMMIT was queued.

In the interlink run two interlink copies of ring numbers arrive, intact, in
number order and within the same skew bound as the ring copies, and both may
carry the same number. The table has two deferral registers, and the
forwarding unit holds two interlink frames and releases them in frame order,
so a settled frame waits behind an earlier one that is still deferred. Each
interlink LOOKUP, settlement and record write is a separate step, and record
writes may issue in any order and at any step. Two interlink frames of
different numbers can therefore be deferred at once, each on its own ring
copies while A and B are corrupted in any order, and be settled in either
order. A sweep restart may come at any step of this run. It clears the
table, the COMMIT queue and the suppression list, and the copies not yet
looked up are lost, because the ports are disabled for a mode change. The
frames in flight keep their fates and settlements but are never committed,
and a deferred interlink frame is settled but never recorded. An injection
counts as a delivery of the number.

In the skew run the entry's age is young, at the edge (the unit in which
either verdict is allowed) or old. It leaves young only when every copy sent
so far has arrived and been committed, because the skew time is above the
A/B skew and far above a frame, and it may become old at any step after
that. A source seen rarely then comes back far behind the window. A copy
judged stale at the edge counts as lost, and every other intact copy must be
delivered once. The DANP run follows one LAN source with the same skew time.
A bad copy takes no LOOKUP and counts as lost, and the LOOKUP of a good copy
is final, recording its port's path when it is NEW.

The properties below are checked in every state.

=====================================  ========================================
Property                               Form
=====================================  ========================================
at most once per source and number     error when a number is delivered or
                                       injected twice
exactly once when a copy is intact     error when a number with a good copy
                                       is closed undelivered
frames sent in are never delivered     error on delivery of the node's source
no second forward in one direction     error when the returning copy is
                                       forwarded while its first pass is in
                                       the table or the suppression list
every DEFER is settled                 invariant: the awaited ring frame is in
                                       flight or its settlement is queued, and
                                       every deferred interlink frame has its
                                       register waiting or its settlement
                                       queued
each interlink deferral settled once   error when an interlink settlement
                                       matches no waiting frame, or two
no deadlock                            the checker's deadlock search: every
                                       state has a step that changes it
=====================================  ========================================

The five runs have 8,319,456 states together, fired 34,426,425 rules and
took 123 s on 8 threads, with the load average of the shared machine between
21 and 26. ``make model-dup_protocol`` took 169 s with the translation and
compilation. Each run passes with the choices below, each a constant of the
model. With any of them set the other way the model fails, and each
counterexample is a directed case of section 10.3.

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
``IL_HELD``     ring A's copy is pending, the first interlink copy is deferred
                on it, A fails and the frame is settled to be sent, and the
                second interlink copy of the number, looked up before the
                record write, is NEW. Both are injected (5 steps)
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
other requesters, as the first contract stated it. A DANP LOOKUP that
returns NEW without recording the port's path fails at once (2 steps), with
the other LAN's copy delivered as well.

The interlink run answers the questions that several open deferrals raise.
A second interlink LOOKUP of a number whose first interlink frame is
deferred, or settled to be sent and not yet recorded, must be DUP with
forward 0, because the number is taken either by the ring copy the first
frame waits for or by the first frame itself. The ``IL_HELD`` counterexample
confirms it. The record writes need no fixed order among themselves or
against other LOOKUPs and MARKs, because each deferral register answers the
compare of every later LOOKUP until its record write is issued, and the
write is seen through the table after that. The model lets them issue in any
order and at any step and passes.

Four limits were taken as assumptions, not as faults. The table's top and
every queued COMMIT stay within half the number space of the newest ring
number, which 16-bit numbers break only after 32,768 frames lost in a row,
and so does a settled interlink frame until its record write. A copy that the
node sent in comes back before its source has moved half the number space
on. Each requester's COMMIT issues and its settlement is broadcast before its
next fate, which the pipeline model shows for ring A and B. The forwarding
unit can hold one deferred ring frame per port at a time.

The runs are cut to stay within five minutes on the shared machine. The
interlink and skew runs let the ring source run only 2 numbers past its
oldest open one, which is the fewest that gives two open numbers, each with
its own copies on A, B and the interlink. A number behind the window then
arises only from the sparse source's jump, and ring copies behind the window
within the skew time are left to the returning-copy run, which keeps 3. The
model has two deferral registers and two interlink frames per run, not the
4 of ``TM_IL_DEFER``. A deferral waits only on ring copies in flight, and
each ring port has one in-flight register, so at most two interlink frames
wait at once, on different numbers. A third or fourth register can only
hold a frame settled to be sent until its record write, which goes ahead of
the next interlink LOOKUP. The interlink run has no copy that comes round
the ring, and only the ring source ages.

10.2 Pipeline model
-------------------

The pipeline model has one set of one way in each bank and one stash slot,
ring LOOKUPs of source 0 with numbers 0 and 1 in a 2-bit space, MARK of
sources 1 and 2, SCRUB with a one-bit coarse time, the issue phase, one
committing frame per port and a settlement flag per port. Every cycle each
ring port may raise a request, give a fate or both. The model keeps an atomic
reference that executes each operation at its issue on the registers as they
stand after that cycle's fates, and it checks every verdict and forward flag,
every entry a COMMIT or MARK writes, the table whenever the pipeline is empty
and no deferral register is in use, a single copy of each source, issue
spacing, no overflow of the committing frames, settlement flags or deferral
registers, and no settlement before the DEFER that names it.

The arbiter follows section 6.1. A ring LOOKUP that has waited 6 cycles goes
ahead of COMMITs and the side place. When both ring ports have waited that
long, the port held back by the older-number rule goes first, and otherwise
the pointer decides. COMMITs issue in fate order, ring A first for fates in
one cycle, and the round robin over ring A, ring B and the side place serves
the rest. Each ring request counts the cycles from its arrival to its issue,
and an invariant holds that count within 9 cycles, or 5 for a LAN port in
DANP.

The interlink requester has four deferral registers. A register is freed
when its settlement to drop goes out, or at its record write when the frame
is sent. The side place issues the record writes first, in settlement order
with the pointer left on the side place, and then the interlink LOOKUP and
MARK in turn. The gate holds an interlink LOOKUP while the registers in use
and the interlink LOOKUPs in stages 1 to 3 number four. A new generation is
the next of four values that no open register and no interlink LOOKUP in the
pipeline holds, and the model checks that at most three are held at every
interlink issue. The mask of ring copies is taken in stage 1 and reduced by
fates up to stage 2, a NEW verdict writes in stage 3 with the same-source
bypass, and each register has a settlement register, broadcast after the
ring settlements, the lowest register first. Ring and interlink LOOKUPs
compare every register in stage 2. The atomic reference defers an interlink
LOOKUP at its issue and writes the number when the last awaited copy fails,
and any LOOKUP that finds a deferred frame there is a duplicate. A frame
that a good fate drops holds the number in neither the reference nor the
pipeline from that fate on, and stays only for its settlement. The
forwarding side holds four deferred interlink frames and asks for the next
frame only while one of them is free. The model checks that every interlink
settlement comes after its own verdict and matches exactly one waiting
frame.

A DANP LAN port issues LOOKUPs with ``lk_final`` set. Such a LOOKUP loads no
in-flight register and gives no fate. When it is NEW it writes the port's
path in stage 3, with the same stage 1 and stage 2 bypass as a COMMIT, and
the reference writes it at issue. Both LAN ports ask for numbers 0 and 1 of
source 0 in any cycle, so copies meet in one cycle and in consecutive issue
slots while the window slides. A LAN port asks again only after its verdict,
because its next frame ends at least 21 cycles later.

The run is split into mixes to stay small, as listed below.

=====  ==================================================================
Mix    Requesters
=====  ==================================================================
1      ring A with MARK of sources 1 and 2, which fills the stash
2      ring A with MARK of source 1 and SCRUB
3      ring A, ring B and the interlink, all on number 0, with every fate
4      the DANP LAN ports on numbers 0 and 1
5      ring A on number 1 with good fates, ring B on number 0 with every
       fate, and the interlink on either
=====  ==================================================================

Mix 3 holds two interlink frames of one number, the second looked up while
the first is deferred or waits for its record write. Mix 5 holds two
deferrals of different numbers at once, each on its own ring copy, settled in
either order, and the ring ports waiting behind COMMITs, record writes and
interlink LOOKUPs.

``make model-dup_pipeline`` translates, compiles and runs the five mixes
together. The counts are listed below. The whole run took 79 s on 8 threads
and the target 112 s with the translation and compilation, at a load average
of about 12 on the shared machine. Each mix was also run alone, one after
another, at the same load.

=====  ==========  ==========  =======
Mix    States      Rules       Time
=====  ==========  ==========  =======
1      96,414      262,266     8 s
2      407,332     1,422,388   21 s
3      360,451     1,074,159   13 s
4      1,404       2,908       < 1 s
5      424,468     1,377,871   12 s
all    1,290,069   4,139,592   79 s
=====  ==========  ==========  =======

The model with the 6-cycle rule and four registers ran past the 300 s limit,
with mix 5 alone past 1.25 million states, so it was cut in two ways. Fields
that no later step reads are cleared or removed, which loses nothing. These
are the generation and mask of a register once it is settled, the outcome held
in the settlement registers, the row contents that stage 3 does not read
except for SCRUB, and the last write when no operation enters stage 2. In mix
5 ring A's fates are now always good, which took mix 5 from 1,008,838 states
to less than half.

The model leaves out the cases below, which are left to the message model
and simulation.

* Ring B in the MARK mixes, and a fate and a request from one port in one
  cycle in mix 5 (mix 3 has both on number 0).
* A failed fate of ring A in mix 5, so a deferral on ring A's copy there is
  always dropped. Two record writes are never owed at once in mixes 3 and 5
  (checked with a copy that asserts it), so the order of the record-write
  queue is not exercised. ``deferrals_settled_in_every_order`` sends two
  deferrals in every order in simulation.
* MARK beside the interlink, so the turn between the interlink LOOKUP and
  MARK is not exercised.
* Numbers behind the window. Numbers 0 and 1 in a window of 2 never fall
  behind it, so the skew-time rule and stale ring frames are left out, and
  the stale rule enters only as a STALE verdict that never forwards.
* Eviction with ring traffic, because a fourth source makes the run too
  large, and the sweep restart.

Faults planted in copies of the cut model gave the results below.

=============================================  ===============================
Fault                                          Result
=============================================  ===============================
ring LOOKUP first after 7 cycles of waiting,   found in mix 5, 101,135 states,
not 6                                          28 cycles
interlink LOOKUP not compared with the         found in mix 3, 21,834 states,
deferral registers                             16 cycles
pointer not moved to the held ring port        not found, mix 5 passes
                                               (425,822 states)
=============================================  ===============================

The 7-cycle rule was found after 796,049 states before the cut. With ring B's
fates good instead of ring A's, mix 5 has 431,004 states and that fault is
not found, so that cut was not taken. The pointer fault is not found with
mix 5's full stimulus either (993,394 states), so since the 6-cycle rule the
model no longer checks the pointer after a grant to the older number, and
``verdict_bound_older_first_with_marks`` is its only check. Before the
6-cycle rule the model found that fault in mix 5 (42,373 states, 20 cycles),
and it found no same-source bypass of a DANP NEW write in mix 4 (77 states,
9 cycles), which was not planted again. On the two-register model, with the
interlink LOOKUP ahead of the record write in the side place, mix 5 still
passed (1.28 million states), so the order of record writes against later
LOOKUPs is free for correctness, as the message model shows.

In release 1 six planted faults were each found within 11 s: no
same-source bypass, no removal of hits that the previous operation
invalidated, no previous-row bypass, no resolution of a DEFER by a fate in
stage 3, no committing-frame comparison, and the round-robin fault below.
The model found one fault of the round robin. With ring A waiting on a
younger number of the source that ring B asks for, a grant to B for the older
number moved the pointer past A to MARK, so a stream of MARKs could pass A
twice. A then waited for its own COMMIT, a MARK, B's COMMIT, B's LOOKUP and a
second MARK, and its verdict came 15 cycles after its request. The model
passes when the pointer moves to A after such a grant.

Building the interlink mix brought out two points of the reference that the
RTL fixes by its timing and that the datasheet states in section 6.5. A
deferral settled by a fate in the interlink LOOKUP's stage 3 is a DEFER
followed by a settlement, not a NEW, and the number is written by the record
write after any COMMIT issued in between, so the reference writes it then
and not at the fate. The table may differ from the reference while a
deferral register is in use, and the record write is checked against the
reference entry like a MARK.

Building the DANP mix brought out one more point. With a LAN port allowed to
ask again before its verdict, a port asking for older numbers of a source in
every issue phase held back the other port's younger number past the
verdict bound. The forwarding unit must keep one LOOKUP per LAN port
outstanding, as the model does.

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
                                       never stop. Every verdict comes within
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

The cases below come from the models of the interlink deferrals and the DANP
lookups, each with the ``dup_table`` test that places it. Their expected
results come from the atomic rules of sections 4 and 6, as the models state
them. In each, S is a source and n a number in its window.

=============================================  ================================
Test                                           Stimulus and expected result
=============================================  ================================
``same_number_twice_from_interlink``           ``IL_HELD``: ring A's LOOKUP of
                                               (S, n) is NEW with no fate yet,
                                               an interlink LOOKUP of (S, n)
                                               is DEFER, and a second one of
                                               (S, n) is raised while it is
                                               deferred and 0 to 8 cycles
                                               after A's fate, good or failed.
                                               The second LOOKUP gets DUP with
                                               forward 0, the first is settled
                                               once, and the number is
                                               injected or delivered once
``deferrals_settled_in_every_order``           ring A's LOOKUP of (S, n) and
                                               ring B's of (S, n + 1) are
                                               pending, interlink LOOKUPs of n
                                               and n + 1 are both DEFER, and
                                               the fates come A first, B first
                                               or together, each good or
                                               failed. Each settlement carries
                                               its own LOOKUP's ``vd_gen``
``ring_copies_against_held_frames``            as above, with ring B copies of
                                               a deferred number and of one
                                               settled to be sent before its
                                               record write, which get DUP
                                               with forward 0
``sweep_with_deferrals_open``                  as above with ``sweep_start``
                                               between the DEFERs and the
                                               fates. Both frames are settled
                                               once, nothing of them is
                                               recorded, and both numbers are
                                               new after ``init_done``
``final_lookups_both_rings``                   DANP: LAN A and LAN B ask for
                                               (S, n) with ``lk_final`` in the
                                               same cycle, from a new source.
                                               A is NEW, B is DUP, and the
                                               window slides and wraps
not placed                                     DANP, a new source: LAN A asks
                                               for (S, n + 1) and LAN B for
                                               (S, n) in the next issue slot,
                                               then A for n and B for n + 1.
                                               The first two are NEW with one
                                               entry of S, the last two are DUP
not placed                                     DANP: LAN B asks for (S, n + 1)
                                               while LAN A's frames of S with
                                               numbers up to n end back to
                                               back. Every verdict comes within
                                               14 cycles of its request
=============================================  ================================

The first case is the message model's ``IL_HELD`` counterexample and the
pipeline model's planted fault of mix 3, where ring B's copy was pending and
the second interlink LOOKUP came 6 cycles after the first. The next three
are runs that the message model reaches and passes, kept because they
exercise the registers' own settlements and the sweep. The fifth is the
planted fault of mix 4, whose second LOOKUP allocated a second entry of S.
The last two cases have no directed test. The sixth covers the window
sliding between consecutive slots, and the last is the trace of a model
fault in which a LAN port asked again before its verdict. It shows the
hazard if the forwarding unit presents a LAN port's next LOOKUP early.
