.. =============================================================================
.. switch.rst : shared buffer, queues and egress schedulers of tm_switch
.. =============================================================================

##########################
tm_switch design datasheet
##########################

1. Design
=========

``tm_switch`` holds every frame that is not cut through by the bypass in a
128 KiB shared buffer of 2,048 cells of 64 bytes. Each of the four ingress
streams (ring A, ring B, interlink, host) passes a head FIFO (32 words on a
ring, 8 words on the flow-controlled interlink and host streams) and a cell
writer that packs the frame into cells from its first beat. Each frame
has one decision from ``tm_fwd``. Admission turns the decision into queue
entries, one per accepted destination, and four egress schedulers stream the
frames out of the buffer. A ring frame bound for the other ring leaves
directly from its head FIFO when that egress is idle with every queue empty.

The unit is split into the modules below.

====================  ==========================================================
Module                Function
====================  ==========================================================
``tm_switch``         top level, ingress gating and interconnect
``tm_buffer``         cell RAM, link RAM, free list, slot schedule
``tm_head_fifo``      ingress FIFO, bypass hold and read port
``tm_cell_writer``    cell packing, frame records, reserve and truncation
``tm_admit``          two-stage admission, occupancy and shared pool
``tm_admit_hold``     hold table and hold state RAM
``tm_admit_release``  reference counts, releases and frees of last copies
``tm_admit_stream``   precharge grants of interlink and host frames
``tm_frame_store``    descriptor RAM and end-information RAM
``tm_queue``          eight class queues of one egress
``tm_egress``         scheduler, prefetch, streaming, bypass and local frames
``tm_egress_class``   strict class sets and deficit round robin search
``tm_egress_relq``    release queue of an egress
``tm_egress_tc``      transparent-clock commit rules of a ring egress
``tm_tc_table``       residence table of a ring egress
``tm_seq_unit``       sequence numbers of new-tag frames
``tm_rec_match``      lookup of a frame among the writers' open records
====================  ==========================================================

2. Buffer
=========

2.1 Cells
---------

The first cell of a frame carries a 20-byte prefix and 44 frame bytes, and
every further cell 64 frame bytes. A frame of ``L`` bytes (without FCS) thus
occupies ``1 + ceil((L - 44) / 64)`` cells, or one cell when ``L`` is 44 or
less. The prefix holds the ingress timestamp as cell words 0 to 4: the PHC
time in bits 95:0 and the raw time in bits 159:96. Every frame carries the
prefix, because the first cell is written before the decision says whether
the timestamp is needed. Interlink and host frames carry a zero prefix.

The cell RAM is eight banks of 256 cells, each bank two 256 x 256 macros side
by side. Cell address bits 10:8 select the bank.

2.1.1 Buffer size
^^^^^^^^^^^^^^^^^

The cell count is a build option. ``TM_NCELL`` sets the number of cells and
``TM_CELL_W`` the width of a cell address, which must be its base-2 logarithm.
Both default to the values below and can be defined on the command line. The
pool, the initial free list, the RAM depths and the bank count follow from
them, and every macro type and pipeline stage is kept at every size. The
builds are listed below.

===============  ==========  =============  =====  ==================  ===========
``TM_NCELL``     Buffer      ``TM_CELL_W``  Banks  ``TM_TOP_RESERVE``  Reset pool
===============  ==========  =============  =====  ==================  ===========
2,048 (default)  128 KiB     11             8      52                  1,819
512              32 KiB      9              2      52                  283
256              16 KiB      8              1      26                  131
===============  ==========  =============  =====  ==================  ===========

``TM_TOP_RESERVE`` is the reset reservation of class 7 at each egress, which
the register block takes from ``tm_defs.vh``. At 256 cells it is 26 cells,
half the value of the larger builds. Four reservations of 52 cells would leave
a pool of 27 cells, below the two maximum frames (50 cells at the reset
``MAX_LEN``) that an interlink frame for both ring ports is precharged, and
the interlink would never be admitted. The reset pool in the table is the pool
outside DANP with every register at its reset value. In every build and mode
the pool at reset holds three maximum frames, which is the largest precharge
(section 3.2).

The occupancy, reservation and limit fields stay 12 bits wide, so the cell
count must stay below 4,096. ``free_cells`` is ``TM_CELL_W`` + 1 bits wide,
and the register block widens it to the 12-bit fields of ``BUF_FREE``. At 512
cells and below the link RAM holds no more than 4,096 bits and is built from
flip-flops by its wrapper. The other figures in this datasheet are those of
the default size. The suite ``switch_ncell256`` builds the unit at 256 cells
and checks that interlink, redundant host and raw host frames, up to
``MAX_LEN`` - 4 bytes and to three egresses, are admitted and sent at the
reset ``QUEUE`` values, also with ring frames stored whole as in DANP.

2.2 Slot schedule
-----------------

The buffer serves its eight clients on a fixed 8-cycle schedule. In every
slot one cell is accessed, and the link RAM entry of the same cell goes with
it.

=====  ================  =================================================  ==========================
Slot   Cell RAM          Link RAM copy 0                                    Link RAM copy 1
=====  ================  =================================================  ==========================
0-3    write, writer n   next pointer of a non-last cell, else a free       same write
                         append
4-7    read, egress n    read at the same address (next pointer)            free-list pop
=====  ================  =================================================  ==========================

The link RAM is kept in two single-port copies of 2,048 x 11 bits. Every
write goes to both. Copy 0 follows the cell schedule, so a reader learns the
next cell with the cell itself. Copy 1 serves the pops of the free list, so
allocation never competes with the readers.

The demand at line rate on all four ports is counted below for the worst
case, 64-byte frames (60 bytes stored, two cells) every 21 cycles on every
ingress, and every egress streaming. Multicast does not add cell accesses,
because a frame is stored once and each egress reads at most its own line
rate.

================================  ==============================  ===================
Access                            Needed per 21 cycles            Available
================================  ==============================  ===================
cell write, per writer            2                               2.6 (own slot)
cell read, per egress             2 (stream and prefetch)         2.6 (own slot)
link write (chain), per writer    1                               2.6 (own slot)
free append, all frames           4                               6.4 (idle writer slots)
free-list pop, all writers        8                               10.5 (slots 4-7)
================================  ==============================  ===================

For 1,518-byte frames the demand falls to one cell in 16 cycles per port and
one free in 386 cycles. Runt frames of one beat at the minimum spacing would
need more pops than the schedule gives, so their writer stalls on its spare
cells and the head FIFO absorbs the difference.

2.3 Free list
-------------

Free cells form a linked list in the link RAM. A frame returns to it with one
write, the link of the list's tail set to the frame's head, so a free costs
one slot whatever the frame's length. One cell always stays in the list,
which keeps the tail valid and makes every append a single write. Each writer
keeps two spare cells popped in advance.

``free_cells`` counts the free list and the spares. It equals 2,048 whenever
no frame is held.

After reset the block writes the 2,048 links of the initial list, one a
cycle, and raises ``init_done`` 2,049 cycles after reset falls.

2.4 Frame records and tables
----------------------------

Each writer keeps up to four frame records, from the first beat until the
frame is decided and complete. A record holds the head cell, the count of
cells written, and at the end the tail, length, status and cell count.
Egresses find a frame in progress by its head cell among the sixteen
records. A complete frame's end information is written to the end RAM, and
its descriptor with its charge to the descriptor RAM at admission, both
indexed by the head cell.

A reference count of two bits per head cell counts the egress copies still
to leave. The egress that ends the last copy sends the frame to the free
list. The counts and the hold states of section 3.3 are kept in RAMs of one
entry per head cell behind ``tm_ram_1r1w``, with a registered read. Each is
2,048 x 2 bits, which the wrapper packs 32 entries to a row of a 64 x 64
register file with bit-masked writes.

A release is taken in stage R0, which reads the count, and the count is
decremented and written back in R1. The last copy's frame goes to the free
list from R1. A release is not taken while a free waits for the buffer or
while R1 holds a last copy, nor in the cycle of admission stage 2, whose
count is written in the next cycle.

A frame that no buffered destination took is freed by its writer as soon as
it is complete. No copy is released before its frame is complete, so
no cell is freed while a reader holds it.

2.5 Length check and cut at the charge
--------------------------------------

A ring writer keeps the ``LEN`` of each decision of its port in a four-entry
queue until that decision's admission result arrives, and then in the
frame's record. A decided frame that ends longer than a non-zero ``LEN`` is a
length error. Only a stated length can be exceeded, because ``LEN`` is
otherwise the frame's own length, 0, or its ``MAX_LEN`` - 4 bytes, where the
MAC has already cut it. The frame is judged when its last cell
is staged if its result has arrived by then, and otherwise when the result
arrives, from the length staged or written. The last cell of a length error
is written with status bit 4, or, if it was already written, the status of
the record is given bit 4.

A ring writer takes no cell beyond the charge of a decided frame, counting
from the cycle in which the admission result arrives. A frame that needs
another cell is cut at the end of its last charged cell and ends with status
bit 4, and the rest of it is discarded up to its end. A frame admitted after
it had already taken more cells than its charge is closed at its current
cell, with status bit 4 and the length of its charged cells, so its copies
also end at the charge. If its last cell is already written, it is given
status bit 4 only. Its cells return to the free list when the last copy has
left, like those of any frame. Until then such a frame holds up to the 6
cells of the ingress reserve beyond its charge.

Every copy of a length error or cut frame leaves bad or not at all. A ring
egress that has started the frame ends it with status bit 4, which the
transmit MAC sends with a stomped FCS, and the interlink adapter sets the
bad-frame bit on the last beat. A copy that is complete when its egress would
start it is discarded (section 4.2), which is always the case for the host
copy. A bypassed copy reads the head FIFO and leaves whole.

Once a decided ring frame has ended in its writer, or been cut, the writer
sends one charge report per frame in record order on ``charge_valid``, with
``charge_cut`` when a buffered copy was cut or ends bad for any reason: a
length error, a cut at the charge or the reserve used up. ``tm_fwd`` fails
the fate of a cut frame, and judges length errors and counts
``LENGTH_ERROR`` from the parser's frame length itself. A record retires only
after its report. The test ``test_switch_charge`` checks charges, admission
results, copies and reports against the charge rule of the interface
specification, section 3.7, with decisions from inside a frame to after its
end.

3. Admission
============

3.1 Ring frames
---------------

Every decision is first registered in a two-entry FIFO of its port. The
decision unit sends the decisions of a ring port at least 4 cycles apart and
those of a stream port at least 8 cycles apart, so the FIFO never overflows
while the rings are served first. The choice
of the next decision (the pick) is registered a cycle ahead, and admission
then takes two stages.

=======  ======================================================================
Stage    Work
=======  ======================================================================
pick     ring decisions before interlink and host decisions, A and B in turn
1        descriptor, charge, and at each egress the occupancy, reservation and
         limit of the frame's class, the need from the pool, the reservation
         and limit tests, the bypass
2        shared-pool test, accepted copies, occupancy, queue entries, results
=======  ======================================================================

A decision can be picked in every cycle. The occupancy and the headrooms
below the reservation and the limit of every queue are registered together,
so stage 1 reads them after the stage 2 of the cycle before. The decision
then in stage 2 is forwarded: wherever it has a candidate copy in the same
class, stage 1 adds its charge to the charge being tested, and its stage 2
registers a free pool less the needs of all its candidate copies. Both count
the copy as accepted before its pool test is known, which can only drop a
copy that would have fitted when the copy ahead of it in the same queue was
dropped. A ring decision is answered on ``adm_valid`` and ``adm_drop`` 3
cycles after it arrives, or 4 cycles if the other ring's decision goes first,
and at most 5 cycles when a precharge grant holds the pick back. A port is
not picked again until its writer has taken the previous result, because
until then its oldest undecided record is the frame just admitted.

A ring frame is charged the cells of its ``LEN``. ``tm_fwd`` gives the
stated length, the frame's own length once it has ended, or the frame's
``MAX_LEN`` - 4 bytes, as taken by its MAC at the Start, while it is still
arriving, so ``LEN`` is not compared with the live ``MAX_LEN`` here. A
``LEN`` of 0 states no length, and the frame is then charged its own cell
count if it has ended, otherwise the cells of ``MAX_LEN`` - 4 bytes. An
interlink or host frame is charged its own cell count. The writer cuts a
ring frame that outgrows its charge and ends it with status bit 4. A stream
frame is not cut by its writer, because its adapter has already cut it at
the ``MAX_LEN`` of its first beat.

Each destination queue ``q`` of the frame is tested in the order A, B,
interlink, host. The copy is accepted if ``occ[q] + n`` is within the
reservation, or within the limit while the shared pool has the cells that the
copy takes beyond the reservation. Otherwise it is dropped, counted on
``ev_tail_drop`` and reported in ``adm_drop``. Stage 1 registers each copy's
need from the pool and the sums of the needs of every combination of copies.
Stage 2 compares all of them with the free pool at once, and each copy then
takes the comparison of itself with the copies accepted before it, so the
outcome is that of testing the copies one after another. A release lowers
``occ[q]`` one cycle after the egress hands it over, so admission sees the
cells of a release one cycle late. The reservations, limits and ``MAX_LEN``
are registered, so a register write reaches admission one cycle later. A
write of a reservation or a limit holds the pick for one cycle and the
precharge grants for three, until the headrooms and the pool use are formed
from the new values.

The shared pool holds the cells that neither a reservation, the free-list
sentinel, the 8 spare cells nor the two ring reserves of 6 cells each set
aside. Its use is the sum over the queues of ``max(occ, reservation)`` plus
the interlink and host precharges. The sum is added in two registered steps
(eight queues of an egress, then the four egresses), so it lags the occupancy
by two cycles, and the registered needs of the two latest stage-2 admissions
are added to it. The free pool is registered from this use. A multicast frame
is charged to each of its queues, which overstates the cells in use and keeps
admission safe.

Before its decision, a ring frame is written from its ingress's reserve of 6
cells, so the first cells never wait. A frame that starts with the reserve
used up keeps its record but stores nothing, and its buffered copies are
dropped at admission.

In DANP a LAN frame is decided only after its end, because its duplicate
verdict needs the trailer. While ``cfg_store_ring`` is set, each ring reserve
therefore holds a maximum frame (``MAX_LEN`` - 4 bytes) more, and the shared
pool is two maximum frames smaller, so a frame of any length is stored whole
before its decision and the frame behind it still finds its first cells. The
input is set in DANP only and changes only while every port is disabled.

3.2 Interlink and host frames
-----------------------------

An interlink or host frame waits at its first beat for a precharge of one
maximum frame at each enabled egress it may reach. The interlink reaches A
and B. A host frame reaches the egresses that ``s_host_reach`` gives with its
first beat, which are A and B for a redundant frame and the ports of its
``port_mask`` for a raw frame. The request comes from the
source, which holds the first beat outside and raises ``s_start_wait``, or
from a first beat offered on ``s_in``. The grant is a one-cycle pulse on
``s_start_grant``, and from the next cycle ``s_in_ready`` takes the first
beat. In the engine the ingress adapter holds the first beat, so a frame that
may not yet enter waits before any of its beats is taken.

A source can withdraw a first beat that raised ``s_start_wait`` before the
beat is taken, at a port disable or a mode write. It then gives a one-cycle
pulse on ``s_start_cancel`` in the cycle after the withdrawal, together with
a pulse on ``s_start_return`` when a grant had already reached it. Both come
from registers. The table gives the signals of the start handshake, each two
bits wide with the interlink in bit 0 and the host in bit 1.

====================  =========  ===============================================================
Signal                Direction  Meaning
====================  =========  ===============================================================
``s_start_wait``      in         a first beat is held outside and asks for its precharge
``s_start_grant``     out        one-cycle grant, registered and masked by a cancel in its cycle
``s_start_cancel``    in         the request of a withdrawn first beat ends, in the next cycle
``s_start_return``    in         with a cancel, the grant of the withdrawn first beat is given
                                 back
====================  =========  ===============================================================

A source raises no request while a grant it owes to a start bit taken inside
a frame is still to come, so a returned grant is always the one of the
withdrawn beat. In the cycle of a cancel the pick of that stream is blocked,
a pick being registered is neither charged nor granted, and a grant
registered for that cycle is masked on ``s_start_grant``. That grant and a
returned one give back the newest granted amount of the stream, which leaves
the pool use through a register one cycle later. The decisions return the
oldest amounts, which belong to frames already taken, so both never meet on
one amount. A return also clears the ingress's held grant. A cancel alone
leaves it, because it may belong to an earlier frame whose first beat is not
yet in the head FIFO. The precharge of a withdrawn frame is back in the pool
use two cycles after the cancel.

Once its first beat is taken, a stream frame is taken at one beat a cycle
except for short waits. Its writer may wait at a cell boundary for a spare
cell (one pop in its own slot every 8 cycles) and for its staging register
(written in its own slot), and at a frame start for a record. The 8-word head
FIFO absorbs most of these, and the bound checker asserts that an open stream
frame with data offered is never stalled for more than 32 cycles.

Each stream keeps the amounts it was granted until its decisions return
them, four at most, and no grant is made while four are held. An interlink
decision can wait for a duplicate verdict or a settlement long after the
frame's end, and the frames behind it are then held off at their first beat.

An interlink frame's precharge of ``k`` maximum frames, ``k`` being the
number of those egresses, is granted when the shared pool holds it and none
of them is closed. An egress is closed while either of these holds:

- it holds more than two maximum frames queued in all its classes,
- one of its class queues cannot take a maximum frame below its limit.

A host frame is judged by its own class, which ``s_host_class`` gives with
its first beat, and only at the egresses it may reach. Its precharge of ``k`` maximum frames is granted when the
shared pool holds it and, at each egress it may reach, the queue of that
class can take a maximum frame within its limit and the classes served ahead
of it or with it hold no more than two maximum frames. For a strict class
these are the classes from it up, and for a class of the deficit round robin
all classes. A higher class is therefore admitted while a lower class of the
same egress is backed up. Stream precharges never come from a reservation,
so ring frames of a class keep its reserved cells.

The tests of both streams are registered from the occupancy, and a grant
takes effect from a register in the next cycle. A grant is therefore made
only when no stage 2 and no grant has come in the two cycles before, and
never beside a pick. The pick in the cycle after a grant is held back,
because its stage 2 would test the pool without the grant.

Ring frames are admitted against the whole pool. A ring egress saturated by
forwarded frames therefore closes itself to the interlink and the host
instead of losing ring frames, and the streams get what the ring traffic
leaves of its capacity. The interlink is granted first when both streams
wait, but each is judged against its own egresses, so a held interlink frame
does not block a host frame that fits.

The class of an interlink frame comes from the parser later in the frame,
so every class queue of an egress takes part in its test. A queue whose limit
is below one maximum frame could never take one, so it is left out of the
interlink test and a small limit never holds frames of other classes. An
interlink frame of that class is charged to the queue past its limit, and
ring frames of the class are tail-dropped there until it drains. The host
test leaves such a queue out in the same way.

An interlink frame granted but not yet decided is not counted at its
egresses.

At the decision the frame is charged its real cell count at each destination,
never dropped, and the precharge is returned. As nothing can be dropped,
``adm_valid`` answers an interlink or host decision in the cycle after it
arrives, ahead of its admission.

3.3 Held copies
---------------

A held copy is the interlink copy of a decision with ``HOLD``, or its host
copy when it has no interlink copy (a unicast to a RedBox or QuadBox, whose
only delivery goes to the host). The interlink and host egresses treat their
held copies alike. The hold state RAM is kept in two copies that take every
write, one read by each of the two egresses.

A decision with ``HOLD`` takes an entry of an 8-entry hold table in the cycle
it arrives. The settlement of (``HOLD_PORT``, ``HOLD_GEN``) is matched there.
Every interlink copy and every held copy writes its hold state (waiting,
drop) to the hold RAM, one row per head cell, in the cycle after its stage 2,
so the outcome stays with the frame however long it waits in its queue. A copy whose
settlement has not come by stage 2 is linked to its entry and written as
waiting. When the settlement comes, the entry writes the outcome in the next
cycle in which admission does not write, and is then freed. If the table is
full, the held copy is dropped as a tail drop.

The interlink and host egresses read the hold state of their two prefetch
registers in turn, one cycle after they give the address, and keep it with
each register. A held copy starts only when its kept state says settled and
intact.

3.4 Hazards
-----------

The pipelines above meet the hazards below as stated. The bound checker
asserts the stage and grant spacing, and checks the reference counts and hold
states against shadow copies of every write.

====================================================  ==========================================================
Hazard                                                Handling
====================================================  ==========================================================
stage 1 reads a queue that stage 2 is changing        the copy in stage 2 is counted as accepted in stage 1 and
                                                      in the pool of the next stage 2
grant beside an admission stage                       no grant beside a pick or a stage 2, or in the two cycles
                                                      after a stage 2 or a grant, no pick right after a grant
grant on its way when its first beat is withdrawn     cancelled at the pick and the registered pick, masked
                                                      in its own cycle, or returned, and its amount given back
register write of a reservation or limit              pick held one cycle, grants three
release reads a count that R1 writes in that cycle    the written count is forwarded to R1 of the second release
reference count written by admission and by R1        no release is taken in stage 2, whose count is written in
                                                      the next cycle
release of a frame whose count is being written       cannot occur, the frame is not yet queued
hold state written while the egress reads it          the RAM gives the old state, which only delays the start,
                                                      and the next read sees the new one
hold read that returns after its register reloaded    dropped, the register's state is cleared at every load
admission and settlement write the hold RAM together  admission first, the settled entry waits in the table
====================================================  ==========================================================

4. Scheduling and egress
========================

4.1 Order of service
--------------------

Each egress has eight class queues, each a linked list of head cells through
a next-frame RAM of its own. The ``STRICT`` top classes are served by strict
priority. Local frames (``s_loc``, ring egresses only) rank directly below
class 7 when class 7 is strict, otherwise above all classes. The remaining
classes share by deficit round robin. A class's deficit grows by its quantum
when its turn comes, and a frame is charged when it is committed, with its
length if known and otherwise ``LEN`` or ``MAX_LEN``. The class keeps the
turn while its deficit is positive, and an empty class loses its deficit.

4.2 Prefetch and commit
-----------------------

Each egress keeps two prefetch registers: the head frame of the highest
non-empty strict class, and the current deficit round robin candidate. Each
holds the frame's first cell, its descriptor and its end information. A
strict register aimed at a lower class is dropped as soon as a higher class
fills, so a top-class frame replaces a prefetched lower one. The scheduler
commits to the next frame at the last beat of the current one, and from idle
the first beat leaves in the commit cycle.

A prefetched frame may start when:

=============================  ================================================
Egress and frame               Start condition
=============================  ================================================
ring egress, ring frame        complete, or two cells written
ring egress, stream frame      complete
interlink, ring frame          first cell written
interlink, held copy           complete and settled
interlink, host frame          complete
host egress                    complete, and settled for a held copy
=============================  ================================================

A frame that is complete with a non-zero status when it would start is
discarded and never sent. A held copy whose settlement says the first copy
was intact is discarded. A frame that started before it was complete and
ended bad leaves with its status on the last beat.

A ring egress discards only at a commit point, because a Follow_Up's lookup
must see the marks of the frame ahead of it. The interlink and host egresses
discard a prefetched frame in any cycle, also while the current frame
streams. At ring line rate both copies of a number often arrive together,
and the second is then a held copy queued directly behind the first. Were it
discarded at the commit, the frame behind it would be prefetched only after
that, and a 64-byte frame would take 24 cycles at the interlink against 21
on the ring.

The two-cell start rule keeps a ring egress from underrunning. Cells of a
frame that is still arriving are written exactly 16 cycles apart, and an
egress that has cell 1 when it starts has 11 beats of cell 0 to output while
it reads the next cell in its slot (at most 7 cycles wait, 2 to load).

Whether the current frame has a further cell to read is decided from the
writer records as they stood one cycle earlier, which keeps the record match
off the cell RAM address. A cell is therefore never read before it is
written, and a read is delayed only where a write slot directly precedes the
read slot. That is the host writer (slot 3) and egress A (slot 4), and a host
frame leaves a ring egress only when it is complete, so no frame loses a read
slot.

4.3 Bypass
----------

A ring frame bound for the other ring takes the bypass when, at its
admission, that egress is idle, all its queues and prefetch registers are
empty, no local frame waits, and the frame's first word is still held in its
head FIFO. A hold is given up 28 words behind the write side of the FIFO.
Admission may start the bypass while the hold is less than 27 words deep,
which leaves one word for the cycle in which the go is registered. The
bypassed copy is not charged and reads the head FIFO one word a cycle behind
the ingress. PTP frames take the bypass like any other frame.

The FIFO keeps two holds. The first frame start that arrives while the
FIFO is idle takes the first hold. The frame directly behind it takes the
second hold, while the first frame waits for its decision or streams on the
bypass. When the first frame ends or loses its hold, the second hold becomes
the first. A frame start that finds both holds taken is not held, and no
later frame is held until the FIFO has passed that frame, because the bypass
reads across a frame boundary only into the frame that follows.

An egress streaming a bypassed frame counts as idle for the frame behind it
from the same ingress, provided its queues and prefetch registers are empty
and no local frame waits. Admission then starts that frame's bypass while
the first one is still leaving, and the egress takes it on at the first
frame's last beat without returning to idle, so the transparent-clock rules
of section 4.5 apply at that beat. The MAC makes the gap between the two
frames by holding ``m_ready`` low, and the FIFO absorbs the words that arrive
meanwhile.

The second frame is offered to admission only once the first frame has
started to stream, and only while the bypass read lagged the write by fewer
than 22 words in the cycle before. From then on the first frame is read one
word a cycle, so the lag grows only during the egress gap, and a gap of up
to 8 cycles leaves the last FIFO word free. Each chained frame carries the
lag of the one ahead plus the difference between the MAC's gap and the
ingress gap. An upstream neighbour with deficit idle count (interface
specification, section 2.2) can add up to a word a frame, so a long enough
burst ends its chain, and the next frame goes through the buffer. The chain
rule depends on the lag held in the FIFO, not on the frame lengths or the
Start lanes.

The egress also keeps the length of its MAC's last gap. After a gap of more
than 8 cycles it refuses a chain, and an idle egress whose MAC is in a gap
takes a bypass only in the first 8 cycles of that gap, until a gap of 8
cycles or less is seen again. Reset counts as a short gap, so the first
train after reset stays on the bypass. No buffered or local frame is
committed while a chained frame is due.

A ring ingress has no flow control, so the last FIFO word is kept for a
frame's last beat. A word inside a frame that finds only that word free is
dropped, with every later inner word of the frame, and the last beat is
stored with ``TM_STAT_TRUNC`` set. The bypassed copy then leaves with a
stomped FCS, and the buffered copies end bad as a cut frame does (section
4.2). The frame is counted as any frame that ends bad at its egress. The
chain rule above keeps this from happening at the rates of section 2.2, and
the bound checker asserts that the first and last beats of a ring frame are
always stored and that a frame that lost a word ends with ``TM_STAT_TRUNC``.

Back-to-back frames of one ingress thus leave at the bypass latency whenever
each frame's decision comes before the start of the frame two places behind
it reaches the FIFO. A frame decided while the one ahead of it still leaves
follows it after the MAC's gap. The unit testbench checks both with frames of
64 to 1,518 bytes at the minimum gap, first with every decision 18 cycles
after the first beat and then with decisions alternately 24 and 12 cycles
after it (``test_bypass_back_to_back_min_gap``). Bursts of 64 frames whose
ingress gap is a cycle shorter than the egress gap end their chains after
five frames and leave whole (``test_bypass_burst_faster_than_egress``), and
trains started on both rings in the first cycle after initialization stay
on the bypass (``test_bypass_trains_from_reset``).

4.4 Egress descriptor
---------------------

``m_eg_desc``, ``m_eg_ts`` and ``m_eg_raw`` are valid with the first beat.
The descriptor is the decision's, with ``PATH`` set to the egress (0 for A,
1 for B) on the ring egresses unless ``RCT`` is set (a trailer frame of
HSR-PRP RedBox mode, whose path field the decision gives), ``SEQ`` filled for ``SEQ_NEW`` frames and
``TC_OP``, ``TC_IDX`` and ``LOCAL`` set at the commit (section 4.5). The
frame store keeps only the decision's ``TM_DESC_DEC_W`` bits. The
first ring egress to commit to a ``SEQ_NEW`` frame takes the number with
``seq_take``, and the other ring egress reads it back, so both copies carry
the same number. The number and a taken flag are kept in the sequence RAM,
one row per head cell. Admission clears the flag, and a request reads the
row and, if the flag is clear, writes the new number, so it is answered two
cycles after it is made. An egress asks for the number once the frame is
ready to start, and from the request until it commits to that frame it keeps
the frame as its candidate. No other class, local frame or prefetch reload
takes its place in that time, so a number drawn by an egress goes to the next
frame it commits, and the numbers it draws leave it in increasing order. The
hold lasts three cycles when the release queue has room, and a top-class
frame that arrives during it waits that much longer. The timestamps come from
the prefix. Local frames
carry a descriptor with ``PATH``, ``LOCAL`` = 1, ``TS_REQ`` from
``s_loc_ts_req``, ``HOST_TAG`` from ``s_loc_tag`` and ``TC_OP`` = ``LOCAL``
when ``s_loc_edit`` is set, all three taken with ``s_loc_sof``, and zero
elsewhere.

A local source must present a beat in every cycle from its first beat to its
last, because the egress passes it straight to the MAC. Before the first beat
is taken the source may withdraw it. The egress commits to a local frame when
it sees the first beat and takes that beat in a later cycle, so an egress
that finds the first beat gone returns to idle with nothing sent and commits
anew. The bound checker asserts that a committed egress waits no more than
two cycles in which the MAC is ready for a first beat.

4.5 Transparent clock
---------------------

Each ring egress keeps a residence table of 8 entries (``tm_tc_table``) for
the two-step Syncs it forwards. An entry is keyed by the frame's
domainNumber, sequenceId and source CRC (``PTP_DOMAIN``, ``PTP_SEQ``,
``PTP_SRC``, 40 bits) and is in one of the states free, allocated, good, bad
and taken. The editor behind the egress writes a Sync's residence into its
entry (fill) and reads it for the Follow_Up (read), which frees the entry.

The rules below are applied when the egress commits to a frame (a buffer
commit or a bypass start) with ``cfg_tc_enable`` high, to a frame whose
descriptor has ``INGRESS`` A or B, ``PTP`` and ``HSR_IN`` set. Every other
frame, and every frame committed with the enable low, leaves with ``TC_OP``
= ``NONE``.

==============================  =================================================================
Frame                           Action at the commit
==============================  =================================================================
Sync, ``TWO_STEP`` = 0          ``TC_OP`` = ``SYNC1``
Sync, ``TWO_STEP`` = 1          entry allocated with the frame's key, ``TC_OP`` = ``SYNC2``,
                                ``TC_IDX`` = entry, marked good or bad at its last beat
Follow_Up, good entry           entry taken, ``TC_OP`` = ``FOLLOW``, ``TC_IDX`` = entry
Follow_Up, no good entry        dropped before its Start, cells returned, ``ev_orphan`` pulses
==============================  =================================================================

None of these rules delays a frame. A Sync or Follow_Up is committed in the
same cycle, by the same bypass or buffer path, as any other ring frame of
its size, and a looked-up Follow_Up that hits starts at that commit.

A two-step Sync's entry is marked good at the Sync's last beat out of the
egress if its end status is zero, and bad otherwise. A Follow_Up committed
at that same last beat sees the mark, so a Follow_Up at the minimum gap
behind its Sync finds its entry. This happens at a buffer commit and at a
chained bypass commit (section 4.3), and both lookups see the mark. The
frame end that drives the mark leaves out the first beat of a bypassed
frame, which is never its last, so the bypass answer does not depend on the
pop of its own frame.

An orphan sends nothing. One whose end is already known at the commit is
discarded at once with its end information. One still arriving is dequeued
at the commit and held in a drop state until its end appears in its write
record, and its cells are then released like those of a sent frame. An
orphan on the bypass has its words popped from the head FIFO unsent until
its last. ``ev_orphan`` pulses once the orphan's end is reached, and only
for a good end, because a bad Follow_Up is discarded as a bad frame.

An allocation whose key is held by an entry that is not taken reuses that
entry without a count, so the table holds at most one untaken entry per
key and a lookup hits at most one entry. Otherwise the lowest free entry is
taken, and with none free the oldest untaken entry is replaced and
``ev_replace`` pulses one cycle later. The allocation order is kept in an
8 x 8 matrix of older-than bits. An entry is in use from its allocation
until the editor's read once taken, or until ``cfg_tc_enable`` low or a
mode change's ``tc_flush`` pulse frees every entry, or until it ages out.
The pulse is registered in the switch before it reaches the tables. An untaken entry counts ticks of 2^16
cycles from its allocation and is freed at the tick after its count reaches
``cfg_tc_age``, so more than ``cfg_tc_age`` and at most ``cfg_tc_age`` + 1
units after it was made. A taken entry does not age, because its Follow_Up
is already leaving. ``cfg_tc_age`` = 0 disables aging. A lookup in the cycle
in which its entry ages out takes the entry.

All eight entries taken at once cannot occur, because an egress sends one
Follow_Up at a time and the editor frees its entry as it leaves. Should it
occur, the oldest taken entry would be replaced and counted, and the
Follow_Up that holds it would leave with the new Sync's residence if that
Sync's fill came first.

The key compare is taken off the commit path. For each prefetch register
the table registers the compare of its key with every entry, computed from
the descriptor as it is loaded, so the compare is ready in the cycle the
descriptor is. The commit sees only the registered matches, the entry
states and the mark of its own cycle. Keys change only at an allocation, and
the next commit of the same egress falls at the allocated Sync's last beat,
by which time the matches have followed the new key. A bypass commit
compares the bypass descriptor, which comes from a register, with the
entries directly.

The mark of its own cycle follows the MAC's ready, which reaches the egress
late. The table therefore also gives the prefetch answer without a mark and
for the marked entry alone, for each of the two prefetch registers. The
egress forms its commits both for a last beat that leaves in the cycle and
for one that stays, from these answers, and the ready only selects between
them. The choice of prefetch register is late as well, because a frame that
arrives at an empty strict queue counts in its own cycle. Every start and
discard term is therefore formed for both registers, and the register select
is applied after them.

An allocation is written into its entry in the cycle after the commit. It is
held in a pending register until then, and every compare, lookup and aging
step of that cycle sees the entry as allocated, so the late commit drives
only the pending register and not the key, age and order registers.

The ports below connect the tables to the egress editors and the registers.
Index ``e`` of each bus is ring egress ``e``.

==================  =========  ===================================================
Port                Direction  Function
==================  =========  ===================================================
``cfg_tc_enable``   in         transparent clock enable, low frees every entry
``cfg_tc_age``      in         entry age in units of 2^16 cycles, 0 never
``tc_flush``        in         mode change: frees every entry, one cycle later
``flush``           in         mode change until the sweep ends: discards every
                               queued frame (section 4.7)
``s_loc_tag``       in         tag of a local frame (8 bits per ring), with
                               ``s_loc_sof``
``s_loc_ts_req``    in         timestamp request of a local frame, with ``s_loc_sof``
``s_loc_edit``      in         local frame edited by the editor, with ``s_loc_sof``
``tc_fill_valid``   in         residence of a two-step Sync into entry ``tc_fill_idx``
``tc_fill_idx``     in         entry filled (3 bits per ring)
``tc_fill_delta``   in         residence written (64 bits per ring)
``tc_rd_valid``     in         read of a taken entry, which frees it
``tc_rd_idx``       in         entry read (3 bits per ring)
``tc_rd_delta``     out        residence of the entry read, the cycle after
                               ``tc_rd_valid``
``ev_orphan``       out        Follow_Up dropped as an orphan, one-cycle pulse
``ev_replace``      out        entry replaced before its Follow_Up, one-cycle pulse
``s_host_reach``    in         egresses a host frame may leave by, with
                               ``s_host_class`` (section 3.2)
==================  =========  ===================================================

4.6 Stream egress rate
----------------------

The interlink and host egresses send frames queued back to back at the rates
below, measured by ``test_stream_egress_queued_rate`` with the consumer always
ready, once with the frames alone and once with a discarded held copy behind
each. A frame of ``n`` beats leaves every ``n`` + 1 cycles or faster on
average, which is well inside the ring pacing of the interface specification,
section 2.2 for the same frame. A single period is longer when the next
frame's prefetch misses its read slot, and periods of up to 20 cycles for a
64-byte frame were seen in other runs, still below its ring slot.

================  =====  ==================  ==================  ===========
Frame on the      Beats  Period, frames      Period, held copy   Ring slot
ring (bytes)             alone (cycles)      behind each         (cycles)
================  =====  ==================  ==================  ===========
64                15     15 to 17            15 to 17            21
65                16     16                  16                  22
127               31     31                  31                  37
1,522             380    380                 380                 386
================  =====  ==================  ==================  ===========

With both copies of every number arriving at line rate, the second held and
discarded, a ring frame reaches either stream egress 33 to 45 cycles after
its first beat (390 to 396 for 1,522-byte frames at the host egress, which
starts only complete frames), and the latency does not grow from frame to
frame (``test_stream_egress_line_rate_duplicates``). The editors behind the
stream egresses take at most ``n`` + 2 cycles for a frame of ``n`` output
beats in every mode (HSR tag and PRP trailer editor datasheet, section 10).
The switch and the editors together are not measured in a unit testbench.

4.7 Mode-change flush and disabled ports
----------------------------------------

A mode change discards every frame queued at the four egresses, because it
was decided and numbered for the old mode. The top drives ``flush`` from the
accepted ``CTRL`` write until its ``init_done`` rises again, and the switch
registers it before it reaches the egresses. The first clock edge at which no
egress commits to a queued frame is therefore the second one after ``flush``
rises. A frame already committed by then, and a bypassed frame already
started, is sent to its end.

While ``flush`` is high, each egress takes the frame in its prefetch register
off its queue through the discard path of section 4.2 as soon as its
descriptor and end information are loaded, and its cells are released as for
a bad frame. No frame starts, no new sequence number is requested, and a
ring egress offers no bypass, so a ring frame decided during the flush is
queued and discarded as well. A frame that is still arriving waits at the
head until its end is known. A held copy is discarded only once it is
settled, because the hold table writes the settlement to the head cell's row
and that cell must not be reused before then.

Every discarded frame that would otherwise have been sent pulses
``ev_tail_drop`` of its egress and class. A frame that ended bad, a held copy
whose settlement marks it a duplicate and an orphan Follow_Up are discarded
for those reasons and not counted. The counters take one event a cycle for
each egress and class, so a flush drop that meets an admission drop of the
same queue is passed on in the next free cycle (up to three are kept).

While ``flush`` is high, ``init_done`` is held low until every class queue
is empty, no frame is being queued, every egress has handed over its
releases and the buffer's free queue is empty, and for 3 cycles after that,
which covers the two release stages of the admission. ``init_done`` then
rises with ``free_cells`` back at its value after reset. The wait is bounded,
because a held copy is the only frame kept at the head and the duplicate
table settles every frame in flight during its sweep (Duplicate table
datasheet, section 6.6). A frame that was already leaving the interlink or
host egress and whose consumer still holds ``m_eg_ready`` low is the one
exception, and its cells return when it has left. In
``test_mode_flush_every_egress`` 51 frames queued at the interlink egress
kept ``init_done`` low for 363 cycles, so a long queue holds it low beyond
the 256 cycles of the table sweep. With ``flush`` high and nothing queued,
``init_done`` stays high.

A disabled port empties its own egress in the same way. The switch registers
each egress's flush level from ``flush`` and the egress's bit of
``cfg_port_enable``, so an egress whose enable falls commits to no queued
frame from the second clock edge after it. The egress finishes the frame it
is sending, and every other frame queued for it is discarded and counted as
above. It offers no bypass while disabled. ``init_done`` is not held for this
drain, because only ``flush`` holds it. A frame committed before the flush
took effect is sent. Its first beat can reach the ring MAC after the
enable fell, so the MAC keeps starting frames for 63 cycles after that (Ring
MACs datasheet, section 3.3). A disabled stream egress keeps only the frame
whose consumer has not yet taken its beats.

5. Latency
==========

The figures below were measured by the unit testbench from the cycle in which
``dec_valid`` is sampled to the cycle in which the egress consumer takes the
first beat, over eight start phases against the slot schedule.

======================================  ===========  ========
Path                                    Measured     Share
======================================  ===========  ========
ring to ring, bypass                    3 cycles     3
ring to interlink, from the buffer      7 to 14      12
top class behind 1,518-byte traffic     21 to 356    386 + 12
======================================  ===========  ========

The bypass is decided in admission stage 1 and keeps its 3 cycles. A copy
through the buffer is queued after stage 2, one cycle later than with the
single-stage admission, so the ring to interlink path takes two cycles more
than its share. They come from the margin that the engine's latency budget
keeps on that path.

6. Reset and initialization
===========================

Reset clears every pointer, count and record. ``s_in_ready`` stays low and
ring input is ignored until ``init_done``, after which a ring ingress starts
at the next start-of-frame beat and a stream ingress discards beats until one
carries the start-of-frame bit. The drain of a mode change (section 4.7)
lowers ``init_done`` without this gating, because the top holds the ports
through their enables.

7. Verification
===============

The unit testbench (``dv/tests/switch``) drives all four ingress streams,
plays the decision unit and the egress consumers, and checks every egress
frame against ``dv/model/switch_model.py``: bytes, descriptor fields,
timestamps, status, order per ingress and class, one sequence number for both
ring copies, local frames, and ``free_cells`` back at 2,048 when the traffic
has drained. The transparent-clock tests take their expected ``TC_OP``,
``TC_IDX``, orphans and replacements from a model of the commit rules in
the testbench, which also plays the editor: it fills an entry 8 cycles after
a two-step Sync's first beat and reads it 8 cycles after its Follow_Up's,
and checks the residence read back. Tail-drop outcomes are taken from ``adm_drop`` and must match
``ev_tail_drop``, together with the flush drops that the model derives from
the frames each egress had started when the flush took effect. The bound checkers assert no ring underrun, stable beats
under backpressure, the slot schedule, the free-list sentinel, no head FIFO
overflow on a ring ingress, admission answers within 5 cycles, no admission
against a record already decided, cell conservation whenever nothing is in
flight, no ring copy taken beyond its reservation and no precharge granted
unless the committed cells (for each queue the larger of its occupancy and
its reservation, summed, and the precharges) stay within the shared pool
with it, no open
stream frame stalled for more than 32 cycles (section 3.2), and the hazards
of section 3.4. The precharge must equal the amounts that the streams still
list as granted, plus an amount given back in the cycle before, which leaves
the precharge one cycle after the list. Each stream lists at most four. A
grant never reaches an ingress that holds one, and a return always finds the
held grant and clears it. The withdrawal stages of section 3.2 have cover
points of their own in the test plan. The reference counts and hold states are checked
against shadow copies of every write, so a release that uses a count other
than the last one written, or a held copy that starts or is discarded
against its current state, fails. Further checkers follow the owner of every
cell from its take by a writer to the return of its frame, the entry order of
each class queue against a reference list, the head FIFO pointers and
timestamp count, and the start of a complete top-class frame at a ring egress
within ``MAX_LEN / 4 + 25`` cycles of the largest ``MAX_LEN`` since reset. The residence table checker asserts
that a Follow_Up takes at most one entry and only one of its own key, that a
bad entry is never taken, and that no two untaken entries hold one key. The
formal proofs of the head FIFO, the
class queues, egress progress and the free list are listed in the Formal
proofs datasheet.

Built at 512 cells, the testbench passes 14 of the first 16 tests in the
table below, and ``test_stream_first_beat_held_outside`` has not been run at
that size.
``test_random_all_ports`` and ``test_strict_and_drr_shares`` expect no tail
drop, but their traffic needs more than the 491 cells of the smaller pool,
and ring copies are dropped there.

===============================================  ============================================
Test                                             Covers
===============================================  ============================================
``test_basic_paths``                             bypass and buffer paths of one ingress
``test_random_all_ports``                        four ingresses, holds, bad frames, all classes
``test_init_then_first_cycle_frames``            ``init_done`` time, frames in the first cycle
``test_latency_figures``                         section 5 figures
``test_finding1_line_rate_busy_egress``          design review, section 2, finding 1
``test_finding6_top_class_behind_lower``         design review, section 2, finding 6
``test_finding11_interlink_full_rate``           design review, section 2, finding 11
``test_finding12_ptp_prefix_cut_through``        design review, section 2, finding 12
``test_strict_and_drr_shares``                   strict class and 3:1 deficit round robin
``test_tail_drop_and_top_reservation``           tail drop and the class 7 reservation
``test_holds_settled_early_and_late``            settlement before and long after the head
``test_reset_mid_traffic``                       reset under traffic, traffic after it
``test_interlink_held_by_saturated_rings``       interlink held off by line-rate ring egresses
``test_stream_past_small_class_limit``           stream frames beside a 4-cell class limit
``test_ring_reserve_used_up``                    ring frames that start with the reserve used up
``test_host_class_beside_backed_up_class``       host class 7 taken beside a backed-up class 0
``test_stream_first_beat_held_outside``          first beats held outside until granted, ring B
                                                 backed up by ring A
``test_raw_host_frame_beside_backed_up_ring``    raw host frame for ring A taken while ring B
                                                 is backed up
``test_tc_sync_then_follow_at_minimum_gap``      mark and lookup in one cycle, one-step Sync
``test_tc_follow_without_sync``                  orphan dropped, counted, cells returned
``test_tc_bad_sync_then_follow``                 bad Sync marks its entry bad, orphan
``test_tc_full_table_replacement``               oldest entry replaced and counted, key reuse
``test_tc_aging``                                entry found inside its age, freed after it
``test_tc_taken_entry_kept_until_read``          a taken entry outlives its age until its read
``test_tc_enable_cleared_between``               enable low frees every entry, no edits
``test_tc_stream_follow_ups_not_looked_up``      interlink and host PTP frames never looked up
``test_tc_local_sideband``                       ``LOCAL``, tag, request and edit of local frames
``test_tc_ptp_frames_not_delayed``               PTP frames on the bypass and cut through like
                                                 any other frame, orphans dropped from both
``test_tc_follow_chained_on_bypass``             Sync and Follow_Up at the minimum gap to an
                                                 idle egress, both decision delays swept, Sync
                                                 ending good and bad, Follow_Up chained at the
                                                 Sync's mark
``test_local_first_beat_withdrawn``              local first beats withdrawn around the commit,
                                                 ring frames behind them still leave
``test_bypass_back_to_back_min_gap``             ring frames of one ingress at the minimum gap
                                                 all leave at the bypass latency
``test_bypass_burst_faster_than_egress``         64-frame bursts a word a frame faster than
                                                 the egress, chain ended by the FIFO lag,
                                                 every frame whole and good
``test_bypass_trains_from_reset``                trains on both rings from the first cycle
                                                 after initialization all on the bypass
``test_lan_decision_after_end``                  DANP: frames of 60 to 1,518 bytes at the
                                                 minimum gap on A and B, decided 2 to 40
                                                 cycles after their end, held copies among
                                                 them, all delivered whole
``test_lan_late_decision_with_bad_ends``         DANP: late decisions with bad ends and
                                                 dropped frames, every cell returned
``test_lan_min_frames_line_rate``                DANP: 60-byte frames at the minimum gap on
                                                 both rings, decided 20 to 45 cycles after
                                                 their end, none lost
``test_host_copies_held``                        held host copies (unicasts to a RedBox)
                                                 settled early and late, beside held
                                                 interlink copies and unheld host copies
``test_interlink_decisions_held``                interlink decisions up to 600 cycles after
                                                 the end, some with no destination, ring
                                                 traffic beside them
``test_stream_egress_queued_rate``               section 4.6 periods at the interlink and host
                                                 egresses, frames alone and with a discarded
                                                 held copy behind each
``test_stream_egress_line_rate_duplicates``      both copies of every number at ring line rate,
                                                 latency to the stream egresses bounded
``test_charge_cut_and_bypass``                   ring A frames with exact, short, long and no
                                                 stated length decided inside the frame: a
                                                 length error ends its buffered copies bad,
                                                 sends no host copy and leaves its bypassed
                                                 ring copy whole, every cell returned
``test_charge_admission``                        a 12-cell interlink class limit against
                                                 600-byte frames charged 10, 11 and 16 cells
                                                 and as a maximum frame
``test_charge_timing``                           300-byte frames longer, shorter, exact and
                                                 without a stated length, decided from 20
                                                 cycles before their last beat to 40 after:
                                                 charge, copies and charge report
``test_drr_deficit_carried``                     quanta of 1,500 and 500 bytes with
                                                 1,000-byte frames: deficits carried, bytes
                                                 split 3:1
``test_stream_runts``                            interlink and host runts of 1 to 13 bytes
                                                 between good frames discarded
``test_mode_flush_every_egress``                 frames queued in several classes at all four
                                                 egresses and frames still arriving at a
                                                 flush, the interlink and host consumers
                                                 stalled: all discarded, counted per egress
                                                 and class, frames leaving sent whole,
                                                 ``init_done`` low until the queues are empty
                                                 and every cell is back, traffic after the
                                                 flush delivered
``test_mode_flush_idle``                         a flush with nothing queued counts nothing,
                                                 keeps ``init_done`` high and leaves
                                                 ``free_cells`` as it was
``test_disabled_ports_discard_queued_frames``    ring A and the interlink disabled with frames
                                                 queued in several classes: frames leaving
                                                 sent whole, the rest discarded and counted
                                                 per egress and class, ``init_done`` high,
                                                 cells returned, traffic after re-enabling
``test_seq_grant_after_discard``                 ring A disabled in each cycle from before its
                                                 request for a new-tag frame's number to after
                                                 its commit: the frame discarded and counted,
                                                 one number for both ring copies of every
                                                 frame, 2,100 new-tag frames behind each
                                                 discard
``test_seq_head_cell_reused_at_ring_a``          the same discard, then one-cell frames for
                                                 ring B only up to the freed head cell, which
                                                 the next new-tag frame for both rings takes
===============================================  ============================================

The first two fail without ``cfg_store_ring``, because a frame longer than
the reserve is cut before its decision. The third found the two-entry
decision FIFO overrun by decisions that queued behind a held one and left in
consecutive cycles, which the spacing above removes.

8. Timing
=========

The unit is synthesized alone at the slow corner with the constraints of the
top (3,200 ps clock, 40 % of the period outside every port). The three
slacks are those defined in the synthesis set-up (Synthesis, section 2). The
table below compares the single-stage admission of commit ``d6673c5``, the
RTL of commit ``0048f83`` before the stream egresses discarded early, the
RTL of commit ``61882f7`` before the commit terms were formed per prefetch
register, and the current RTL, all measured with ``make synth-tm_switch``.

==================  ===========  ===========  ===========  ==========
Slack (ps)          ``d6673c5``  ``0048f83``  ``61882f7``  Current
==================  ===========  ===========  ===========  ==========
netlist             -183         +191         +38          +94
register-path       -183         +191         +205         +190
layout estimate     +38          +13          +58          +35
==================  ===========  ===========  ===========  ==========

The worst path now runs from ``cfg_quantum`` of the host egress through the
deficit refill to its round-robin prefetch head, the worst
register-to-register path from the hold table's valid bits to the host copy
of the hold state RAM, and the worst path of the layout estimate from the
strict prefetch head of ring egress B through its record match and the
first-beat commit to the descriptor output register. The paths from
``m_eg_ready`` through the ``s_loc_ready`` gate to the release queue and the
end register move by more than 300 ps with changes that leave the logic
unchanged, and they remain the least predictable ones.
The mode-change flush (section 4.7) registers its tail-drop events behind
one flip-flop on the discard, because a one-hot event register loaded by the
discard itself gave a netlist slack of -87 ps on the path from
``m_eg_ready`` of ring egress A to its release queue. Note that the results move by about
200 ps with small changes away from the worst path, so small differences
between revisions are not significant. The early discard alone, which leaves
the ring egresses unchanged, gave a netlist slack of -4 ps on the
timestamp load of ring egress A, with +189 ps and +31 ps for the other two.

The repairs that brought the unit to the clock are the two admission stages
with the pool test for every combination of copies at once (section 3.1),
the headroom registers that make stage 1 a select and a compare, the stage-2
charge selected into values formed with and without it, the registered
precharge requests and grants (section 3.2), the per-cell state in register
files (section 2.4), the current frame's end taken from its register in the
egress, whose end information for the next frame is loaded whenever it could
commit, the deficit charge formed from its own prefetch register, and the
timestamps of the prefetched frame loaded at every commit point. The first
cell of the prefetched frame is loaded into the current cell register
whenever the egress could commit to it, and the prefetch select follows the
strict classes alone, which keeps a local frame's start off that 512-bit
load. Each egress forms its commits for a last beat that leaves and for one
that stays, and ``m_eg_ready`` only selects between them (section 4.5).
Its start and discard terms are formed for both prefetch registers and the
register select is applied last, which keeps a same-cycle queue arrival off
the commit. In the full top that arrival had been the worst path of the
layout estimate, at +2 ps to the raw timestamp register of ring egress B.
Commits taken through the frame end gave a netlist slack of -165 ps from
``m_eg_ready`` of ring egress A to its class queue heads.
