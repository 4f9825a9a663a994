.. =============================================================================
.. formal.rst : formal proofs of the datapath, timing and host units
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
to the depth given, in cycles. The results and times come from the formal
step of ``.ci/run`` on the final release-3 RTL (commit ``68763a7``, whose
RTL is that of ``0c3fb99``), where the 23 tasks ran three at a time beside
the suites and the coverage run, on a machine shared with a netlist
simulation. The step took 421 s, and every task passed.

=========================  =====================================  ====================================  ===============  =============  ======  ======
Task                       Unit and size                          Property                              Engine           Kind, depth    Result  Time
=========================  =====================================  ====================================  ===============  =============  ======  ======
``axis_rx``                ``tm_axis_rx`` as shipped              no ``tready`` from the first edge     smtbmc yices     full, 20       pass    1 s
                                                                  of a reset or before ``init_done``,
                                                                  internal valid held with a stable
                                                                  beat
``axis_tx_il``             ``tm_axis_tx``, interlink              ``tvalid`` held until ``tready``      smtbmc yices     full, 20       pass    1 s
                                                                  with a stable beat, no ``tvalid``
                                                                  from the first edge of a reset, no
                                                                  ``s_ready`` after it, no first beat
                                                                  offered anew from the cycle after
                                                                  ``sweep_start`` until ``init_done``
``axis_tx_host``           ``tm_axis_tx``, host                   as ``axis_tx_il``, 104-bit            smtbmc yices     full, 20       pass    2 s
                                                                  ``tuser``
``host_regs``              ``tm_host_regs`` as shipped            every channel ready in the first      smtbmc yices     full, 6        pass    17 s
                                                                  cycle after reset, no response from
                                                                  the first edge of a reset,
                                                                  ``bvalid`` and ``rvalid`` held with
                                                                  a stable response
``head_fifo_ring``         ``tm_head_fifo``, 32 words, bypass     words between the pointers within     smtbmc yices     full, 4        pass    1 s
                                                                  the depth, bypass pointer inside
                                                                  the written words, no write over a
                                                                  word still to be read
``head_fifo_stream``       ``tm_head_fifo``, 8 words              as ``head_fifo_ring``                 smtbmc yices     full, 4        pass    1 s
``head_fifo_ring_meta``    ``tm_head_fifo``, 32 words, bypass     one timestamp per frame start in the  smtbmc yices     full, 6        pass    8 s
                                                                  FIFO, no timestamp overflow or
                                                                  underflow
``head_fifo_stream_meta``  ``tm_head_fifo``, 8 words              as ``head_fifo_ring_meta``            smtbmc yices     full, 6        pass    1 s
``queue``                  ``tm_queue``, 8 classes, 4 cells       class non-empty exactly while a cell  smtbmc bitwuzla  full, 3        pass    14 s
                                                                  of it is queued, head and dequeue
                                                                  are the cell that entered first
``egress``                 ``tm_egress`` ring A and a             a queued class 7 frame is dequeued    smtbmc yices     bounded, 40    pass    68 s
                           ``tm_queue``, 4 cells                  within 24 cycles
``dup_lookup``             ``tm_dup_table``, 2 sets, 1 way,       every row or stash write after the    smtbmc bitwuzla  full, 4        pass    2 s
                           2 stash slots, window 8, interlink     sweep belongs to a COMMIT, MARK,
                           requester and ``lk_final`` free        SCRUB or final LOOKUP judged NEW in
                                                                  stage 3
``dup_table``              as ``dup_lookup``, two sources         at most one delivery or injection of  abc bmc3         bounded, 19    pass    79 s
                           sharing their set in both banks, both  a source and number, exactly one
                           rings and the interlink with several   once a good copy was judged inside
                           deferrals, or both rings in DANP with  the window and all is settled, no
                           final LOOKUPs                          STALE verdict forwarded
``buffer_writers``         ``tm_buffer``, 64 cells, all writers   a spare handed to a writer is free,   smtbmc yices     bounded, 76    pass    155 s
                                                                  no two writers get one cell, free,
                                                                  held and returning cells add up to
                                                                  64
``buffer_one_writer``      ``tm_buffer``, 64 cells, writer 0      as ``buffer_writers``                 smtbmc yices     bounded, 81    pass    223 s
``tc_table``               ``tm_tc_table`` as shipped, 8          a lookup takes at most one entry,     smtbmc bitwuzla  full, 3        pass    25 s
                           entries                                the one it names, of its own key and
                                                                  never one marked bad, no two live
                                                                  entries share a key, a taken entry
                                                                  stays taken until its read
``egress_local``           ``tm_egress`` ring A and a             a due local frame waits at most 2     smtbmc yices     bounded, 40    pass    177 s
                           ``tm_queue``, 4 cells                  cycles besides the beats of other
                                                                  frames, and only class 7 and one
                                                                  bypassed frame granted in its first
                                                                  two cycles pass it
``tc_edit``                ``tm_tc_edit`` as shipped              every beat leaves 5 line moves after  smtbmc yices     full, 4        pass    1 s
                                                                  entry with its framing, keep and
                                                                  status, input held only while the
                                                                  MAC holds a first beat
``phc_pps``                ``tm_phc`` as shipped                  ``pps_out`` follows a reference       smtbmc yices     bounded, 24    pass    29 s
                                                                  pulse: an edge at every second
                                                                  reached by counting with the gate
                                                                  open and at no other, ``PPS_WIDTH``
                                                                  cycles high
``phc_capture``            ``tm_phc_capture`` as shipped          each FIFO follows a reference queue:  smtbmc bitwuzla  full, 6        pass    7 s
                                                                  count within 4, no pop of an empty
                                                                  FIFO, head the oldest time, a loss
                                                                  exactly when full
``node_table``             ``tm_sup_table`` as shipped, 64 sets   a MAC is held in at most one way of   smtbmc bitwuzla  full, 3        pass    2 s
                           of 4 ways                              a set, and only in its own set
``sup_sweep``              ``tm_sup_table``, row RAM cut, sweep   every tick gets its own visit within  abc bmc3         bounded, 150   pass    12 s
                           period 24 cycles                       18 cycles, before the next tick,
                                                                  sets visited in order
``pps_gate``               ``tm_servo_state`` and ``tm_phc`` as   gate code LOCKED or HOLDOVER only in  smtbmc yices     full, 3        pass    1 s
                           shipped                                those states, no PPS start behind a
                                                                  closed gate
``servo_miss``             ``tm_servo_state`` as shipped          LOCKED left for HOLDOVER only on the  smtbmc yices     full, 4        pass    2 s
                                                                  second missed round in a row,
                                                                  2 x ``ROUND_PERIOD`` - 1 cycles or
                                                                  more after the last offset
=========================  =====================================  ====================================  ===============  =============  ======  ======

The harnesses of ``axis_tx``, ``queue``, ``egress``, ``dup_table`` and
``buffer_writers`` were also run once with a planted assertion that the trigger of
their property never occurs (a held beat, a dequeue from a class of two cells,
a wait above 20 cycles, a delivery, a settled pair delivered once, an append
to the free list). Each of these failed,
so those proofs do not pass for lack of reachable behaviour. The timestamp
failure shows the same for the head FIFO harness.

The two ``axis_tx`` tasks with the sweep property passed on the RTL of commit
``f66f802`` in 1 s and 2 s. With the adapter's sweep gate removed from a
copy, the interlink task fails in its base case.

2.1 AXI handshakes
------------------

The adapters and the register block are proved at full size with every input
free apart from reset in the first cycle. ``tm_axis_rx`` also assumes that
``init_done`` is low in the cycle after reset and falls otherwise only in the
cycle after ``sweep_start``, as the top drives it. No assumption is made on the AXI masters, so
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
Class 7 is strict and the configuration stays fixed after reset. The flush of
a mode change (Switch datasheet, section 4.7) is a free input in this proof
and in that of section 2.7, so a flushed class 7 frame counts as dequeued.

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

2.6 Residence table
-------------------

The table proof builds ``tm_tc_table`` as shipped and wires it as
``tm_egress_tc`` does. The harness holds the two prefetch key registers,
which load ``load_key`` under ``pre_load`` as the egress's prefetch
descriptors do, and commits with the bypass key when ``byp_sel`` is set or
with the key of prefetch register ``pre_sel`` otherwise, for allocations and
lookups alike. The keys, the loads, the selects, the age, ``TC_CTRL`` bit 0
and the fills are free. The commit rules of the egress are assumed as listed
below.

* A commit is an allocation or a lookup, one a cycle.
* An allocation opens a two-step Sync. Its mark comes with its last beat two
  or more cycles later (a Sync has 11 beats or more), and no commit is made
  while the Sync streams before that beat.
* The editor reads only an entry that was taken and not yet read since
  ``TC_CTRL`` bit 0 was last low.
* A Follow_Up commits only while fewer than seven taken entries await their
  read. The editor reads an entry a fixed number of cycles after the commit
  of its Follow_Up, which is far shorter than seven Follow_Ups.

The harness records the entries marked bad and clears the record at the
entry's next allocation. It also records the entries taken and not yet read,
and clears that record when ``TC_CTRL`` bit 0 is low, because a disable frees
every entry.

The entry states, with the pending allocation applied, are checked: an
entry becomes taken only in the cycle after a lookup that hit and named it,
at most one entry becomes taken at a time, the taken entry holds the
lookup's key and was not marked bad, no two entries that are neither free
nor taken hold one key, and an entry taken and not yet read stays taken.
The induction is strengthened by the pending allocation being the open
Sync's, by its entry being the only allocated one, by an entry marked bad
staying bad or free, by every taken entry awaiting its read, by valid state
codes, by a total allocation order among the entries in use, and by the
registered prefetch compare, which matches the keys unless an allocation
was made in the cycle before. The allocation order is needed because an
allocation that finds no oldest candidate falls back to entry 0.

A bypass compare of the pending key is not reached under these rules,
because no commit follows an allocation in the next cycle. A copy whose
bypass compare ignores the pending key therefore still passes.

2.7 Local frames
----------------

The local-frame proof extends the harness of section 2.3 with bypass and
local frames. The bypass side stands for the head FIFO and the admission of
the other ring. A frame start is held only while fewer than two frames are
held, so the second held frame is the one directly behind the first. A frame
is granted only while it is held and not yet granted, and admission gives
``byp_go`` in the cycle after ``byp_ready`` and after the hold it answers,
so at most two frames are granted and not yet sent. A granted frame has a
word in every cycle until its last, because its start is already written
when it is granted and the ingress writes a word every cycle of a frame
while the bypass reads one a cycle behind. The frame lengths are free. The
27-word limit on a hold is left out, which only adds grants. A local frame
is held at its first beat until that beat is taken, and then has a beat
every cycle. The consumer takes every beat.

A local frame is due from the cycle its first beat is presented until that
beat is taken. The wait counts the cycles in which a local frame is due, no
class 7 frame is queued and no beat of another frame is taken. It stays
within 2 cycles to depth 40. A bound of 1 fails at cycle 5: ``byp_ready``
was set in the cycle the local frame came, which holds the local commit for
one cycle. While a local frame is due and no class 7 frame is queued, no
frame is dequeued, ``byp_go`` comes only in the first two cycles of the
wait, and at most one bypassed frame starts, either at once from idle or
chained at the last beat of the bypassed frame in progress.

The bound for a ring egress is therefore as follows. A local frame presented
to an idle egress starts after the beats of at most one bypassed frame and
2 cycles. Behind a frame in progress it starts after that frame's remaining
beats, the beats of at most one more bypassed frame and 2 cycles. The
bypassed frame may pass it when it was granted on a ``byp_ready`` of the
cycle before the local frame was presented or of the cycle it was, or when
it was granted before and chained behind the frame in progress. Its start
can fall in any later cycle of the wait, at the last beat of that frame.

A cover run of the harness to depth 20 reaches a grant in the second cycle
of the wait by an idle egress at cycle 4, a chained grant during the wait at
cycle 10, and a chained start in the third cycle of the wait or later at
cycle 11. The egress checker states the same bound in simulation
(``a_local_starts``, ``a_local_not_passed``, ``a_local_bypass_window`` and
``a_local_one_bypass``).

2.8 Editor delay
----------------

``tm_tc_edit`` is compared with a reference line of 5 stages that moves
whenever its last stage is empty or taken. The MAC holds only a first beat,
and every other input is free. Output valid, start, end, keep and status
equal those of the reference, ``s_ready`` is the reference's move, and the
input is held only while the MAC holds a first beat. A gap toward the MAC
inside a frame is therefore one the input had, and every beat takes 5 line
moves. A held output beat is reached at cycle 7.

2.9 PPS output
--------------

``tm_phc`` is built as shipped with the capture inputs and the servo ports
tied low. After reset
every input is free, with set and step nanoseconds below 10^9, so the solver
chooses set and step values that bring a second boundary within the depth.
The reference marks cycle c as a second reached by counting when the seconds
of ``time_bus`` differ from those of cycle c - 1 and no set or step was
requested in cycle c - 4, whose request takes effect on the bus in cycle c.
A pulse starts at such a second if the gate of cycle c - 1 is open
(``PPS_CTRL`` bit 0, ``CLOCK_STATE`` 1 or 2, ``PPS_WIDTH`` not 0) and lasts
``PPS_WIDTH`` cycles from its last start. ``pps_out`` equals the reference
pulse to depth 24. Within the depth the first edge comes at cycle 7, a
second edge at cycle 9, a set or step that changes the seconds with the gate
open at cycle 7, and the restart of a pulse in progress at cycle 9.

2.10 Event capture
------------------

``tm_phc_capture`` is compared with a reference queue of 4 times per input.
An input first sampled high by the clock edge that opens cycle c captures
the time of cycle c, and edges sampled in the first three cycles after reset
are ignored. The inputs stay high and low for two cycles or more. The count
equals the reference count, so it stays within 4 and a pop of an empty FIFO
changes nothing, the head is the oldest reference time, and
``ev_cap_overflow`` is set exactly when an edge finds the reference full
after the pop of its cycle. The induction is strengthened by the pointers,
the memory words and the synchronizer and edge registers. A bounded check of
32 cycles reaches an edge and a pop at a full FIFO at cycle 21 and a loss
at cycle 22.

2.11 Node table
---------------

``tm_sup_table`` is built at full size, 64 sets of 4 ways, with every input
free after the first cycle: supervision updates of A and B with any MAC,
learns in any mode, host and walker reads, sweep ticks, mode sweeps, reset,
the time and the registers. One set is watched, free but fixed, and read from
the RAM array by hierarchical reference once the initialization has cleared
it. No two valid ways of the set hold one MAC, and every valid way holds a
MAC whose hash is the set. The induction is strengthened by the operation in
flight: a keyed operation's set is its MAC's hash, from its judge phase the
RAM output equals the stored row of its set, and in its write phase the hit
and free ways are those of that row. A grant in the judge phase abandons the
operation in flight, which loses an update but keeps the ways distinct, so a
copy with that fault still passes.

2.12 Node-table sweep
---------------------

The sweep proof drives ``tm_sup_table`` with a tick every 24 cycles, which
stands for ``SUP_SWEEP``, and cuts the row RAM, whose data only the judged
results use, so its output is free. There is no mode sweep. The other
requesters are limited to the rates of the supervision datasheet (section
5.3): a supervision frame ends at most once in 21 cycles on each port, a
learn is offered at most once in 15 cycles, and a host read comes at most
once in 21 cycles. The walker raises its request at least 21 cycles after
its last grant, which holds for ``SUP_INTERVAL`` of 5,376 cycles or more, and
holds it through the three cycles of its read.

The reference counts the ticks after the initialization that have no visit
yet. That count stays within 1, a visit is made only for a tick, the oldest
tick waits at most 18 cycles, and the visits take the sets in order from 0.
A bound of 17 cycles fails at cycle 92. Every tick therefore has its own
visit before the next, and set s is visited once in every 64 ticks, so two
visits of a set are at most 64 x 24 + 18 cycles apart, and the first comes
within (s + 1) x 24 + 18 cycles of the initialization's end. Only the period
of 24 was run. The wait of a tick does not depend on the period while no
two ticks share a wait, which suggests the same for any ``SUP_SWEEP`` of 19
cycles or more, but that is not proved. The depth of 150
cycles covers the 65 cycles of the initialization and 85 cycles of traffic,
about 3.5 periods. A full proof with ``abc pdr`` was left undecided after 10
minutes, and k-induction to 24 steps failed on unreachable request states.

2.13 PPS gate
-------------

``tm_servo_state`` and ``tm_phc`` are connected as the register block
connects them: the PHC takes the servo's gate code while ``srv_active`` is
set and a free host ``CLOCK_STATE`` otherwise. Every other input is free,
with nanoseconds below 10^9. The gate code is LOCKED only in the state LOCKED
and HOLDOVER only in HOLDOVER. ``pps_out`` rises only when the gate of the
cycle before was open (``PPS_CTRL`` bit 0 and code 1 or 2), and, when the
servo was active in that cycle, its state was LOCKED or HOLDOVER. A copy of
the harness that asserts no pulse ever starts under an active servo fails at
cycle 7, so that case is reached.

2.14 Missed rounds
------------------

``tm_servo_state`` is built alone with the round outcomes (offsets, lock and
unlock flags, steps) and the registers free. The round period stays fixed
after reset, and ``MISS_LIMIT`` is 2 or more, as the registers store it. The
reference counts the missed-round pulses and the cycles since the last
offset, step or disable. LOCKED is left for HOLDOVER only in a cycle with a
missed round, after an earlier missed round with no offset, step or disable
between them, and at least 2 x ``ROUND_PERIOD`` - 1 cycles after the last
of those. LOCKED is left for any other state only on an offset, a step or a
disable. The induction is strengthened by the servo's missed count staying
within the reference count, and its round timer within the quiet cycles and
one period below them once a round was missed.

2.15 Faults planted in copies
-----------------------------

Each new proof was run on copies of its unit with one planted fault, kept
out of the repository. Every fault below fails the proof in a trace from
reset, at the cycle given. The prove tasks were run as bounded checks for
this. The last ``egress_local`` fault was run on the current harness of
section 2.7, the others on the harness before the egress chained bypassed
frames.

==================  ======================================================================  =====
Task                Fault in the copy                                                       Cycle
==================  ======================================================================  =====
``tc_table``        a bypass lookup also takes an entry marked bad                          6
``tc_table``        a prefetch lookup hits on the key compare of either prefetch register   5
``tc_table``        a read frees every taken entry, not only the one it names               9
``egress_local``    local frames rank below every strict class                              5
``egress_local``    a local frame commits only while every class queue is empty             5
``egress_local``    ``byp_ready`` ignores a waiting local frame                             5
``egress_local``    ``byp_ready`` ignores a local frame while a bypassed frame leaves       10
``tc_edit``         the line moves only while the MAC is ready                              2
``tc_edit``         the last keep stage is not shifted                                      7
``phc_pps``         no set mask on the tick                                                 7
``phc_pps``         no step mask on the tick                                                6
``phc_pps``         the pulse starts one cycle early                                        6
``phc_pps``         the pulse is one cycle too long                                         8
``phc_capture``     an empty FIFO is popped                                                 3
``phc_capture``     the time of the cycle after is stored                                   6
``phc_capture``     an edge is lost that a pop of its cycle made room for                   22
``node_table``      a learn of a known MAC takes a free way                                 ind.
``node_table``      a new entry is written into every free way                              ind.
``node_table``      a learn takes the set of the sweep index                                ind.
``sup_sweep``       a sweep visit waits for an idle table                                   94  
``sup_sweep``       a host grant clears a waiting sweep tick                                94  
``pps_gate``        the gate code follows the state one cycle late                          5
``pps_gate``        the PHC gate also opens on code 3 (EXPIRED)                             7
``servo_miss``      LOCKED is left one missed round early                                   4
``servo_miss``      an offset does not clear the missed count                               4
==================  ======================================================================  =====

The ``node_table`` faults were run as the prove task, and each fails the
induction step ("ind."), the first two on the uniqueness assertion and the
third on the set of the keyed operation. A trace from reset would need the
65 cycles of the initialization first, and a bounded check of 76 cycles was
not done after 10 minutes. The second ``servo_miss`` fault fails the
strengthening invariant at cycle 4, and the property itself at cycle 5 with
the invariants taken out.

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

The residence table proof takes the egress's commit rules as assumptions
(section 2.6), which are not proved for ``tm_egress_tc``. Reads after a
disable of entries taken before it are outside the proof. The switch
datasheet (section 4.3) takes the bypass only when no local frame waits. A
bypass is still granted in the first or second cycle of a local frame's wait
on a ``byp_ready`` of the cycle before it was presented or of the cycle it
was presented (section 2.7). An idle egress commits it then, and a chained
one at the last beat of the bypassed frame in progress, so the rule holds
for grants from the third cycle of the wait only. The local-frame proof
leaves out the 27-word hold limit of the switch datasheet (section 4.3),
which only adds grants, and drives ``m_ready`` high, so it sees no MAC gap.

When the egress chains bypassed frames of one ingress, a bypass commit can
fall at the last beat of a bypassed two-step Sync, which carries that Sync's
mark. The table's bypass answer takes the entry marked good in that cycle,
as the prefetch answer does, and the table proof of section 2.6 passes on
it. A Follow_Up chained directly behind its own Sync was not run at the
egress in a proof.

The data of frames
that ``tm_tc_edit`` does not edit is not proved.

The sweep proof is bounded to 150 cycles and assumes the request rates of
section 2.12. Host reads have priority over the sweep and nothing limits
their rate in the table. With a host read allowed every 2 cycles, which the
register block can take, a harness run with that gap found a second tick
arriving while the first still waited at cycle 98, so a host that writes
``NODE_INDEX`` back to back holds off the sweep. By the same reasoning, not
run, so does the walker with a ``SUP_INTERVAL`` below about 768 cycles, where
a walk asks for a read at every grant and is cut short by the next own
frame.

The supervision datasheet (section 5.3) keeps the sweep period for any
``SUP_SWEEP`` of 12 cycles or more. A run of the harness with a period of 12
found a tick arriving while the one before still waited at cycle 86, behind
a learn, a walker read, a host read and updates of B and A granted in turn,
each within the rates above.

The node-table proof checks one set at a time, which covers every set
because the set is free, and says nothing about lost updates. The PPS gate
proof takes the register block's multiplexer as written in the harness, not
``tm_host_ptp_regs`` itself.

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
                                                        eviction), ``a_defer_room``, ``a_il_defer_limit``,
                                                        ``a_il_gen_unique``, ``a_il_settled_once``
``tm_dup_table_chk``       ``dup_table``,               ``a_stale_not_forwarded``: no STALE verdict of ring A,
                           ``dup_smoke``                ring B or the interlink with its forward flag set
``tm_cell_owner_chk``      ``switch``                   ``a_take_free``, ``a_free_once``,
                                                        ``a_chain_to_tail``, ``a_cells_add_up``
``tm_tc_table_chk``        ``switch``                   ``a_one_entry_taken``, ``a_own_key_taken``,
                                                        ``a_bad_never_taken``, ``a_one_take``,
                                                        ``a_take_named``, ``a_take_own_key``,
                                                        ``a_marked_bad_not_taken``, ``a_alloc_not_waiting``,
                                                        ``a_taken_until_read``, ``a_one_entry_per_key``
``tm_egress_chk``          ``switch``                   ``a_local_starts``, ``a_local_not_passed``,
                                                        ``a_local_bypass_window`` (ring egresses)
``tm_tc_edit_chk``         ``tc_edit``                  ``a_constant_delay``, ``a_delayed_framing``
``tm_phc_chk``             ``phc``                      ``ap_pps_edge_gated``, ``ap_pps_every_second``,
                                                        ``ap_pps_width``, ``ap_count_ref``, ``ap_head_oldest``,
                                                        ``ap_overflow_ref``
``tm_sup_table_chk``       ``supervision``              ``ap_mac_one_way`` and ``ap_mac_own_set`` on every row
                                                        written, ``ap_sweep_tick_served``, ``ap_sweep_wait``
                                                        and ``ap_sweep_in_order``
``tm_servo_chk``           ``servo``                    ``ap_gate_locked_only_locked``,
                                                        ``ap_gate_holdover_only_holdover``,
                                                        ``ap_holdover_two_rounds``
=========================  ===========================  =====================================================

``tm_cell_owner_chk`` keeps the owner of every cell at full size: a cell
becomes held when a writer takes it as a spare, and free when the frame
holding it is returned, found by following the chain from the frame's head
through the link writes. ``tm_dup_once_chk`` follows ring A and ring B frames
from request to fate as the formal harness does. None of the new assertions
fired in the ``switch``, ``dup_table`` and ``dup_smoke`` suites. The timestamp
overflow of section 3 was not reached by the ``switch`` suite.

The checkers of the residence table, the local frames, the editor and the PHC
carry the reference models of their proofs, and none of their assertions fired
in the ``switch``, ``tc_edit`` and ``phc`` suites. Copies of ``tm_phc`` with a
pulse one cycle too long, and of ``tm_phc_capture`` losing an edge that a pop
of its cycle made room for, were run in the ``phc`` suite with the testbench's
own compare of that output turned off, and ``ap_pps_width`` and
``ap_count_ref`` fired.

In the ``test_switch_tc`` tests of the ``switch`` suite, a copy of
``tm_tc_table`` whose lookups also take a bad entry fired
``a_bad_never_taken`` and ``a_marked_bad_not_taken``, and a copy whose read
frees every taken entry fired ``a_taken_until_read``. In the whole suite, run
on the egress before PTP frames took the bypass, a copy of ``tm_egress`` that
commits a local frame only while every class queue is empty fired
``a_local_starts``, and one whose ``byp_ready`` ignores a waiting local frame
fired ``a_local_bypass_window``. A copy that ranks local frames below every
strict class passed the suite, so that case is found by the ``egress_local``
proof alone.

``tm_sup_table_chk`` checks the node-table properties on every row written,
and the sweep properties while ``SUP_SWEEP`` is 24 or more and no two host or
walker grants have come within 21 cycles since the last visit, the rates of
the proof. ``ap_holdover_two_rounds`` in ``tm_servo_chk`` keeps the count of
missed rounds and quiet cycles of the ``servo_miss`` reference, and skips the
period test when ``ROUND_PERIOD`` changed since the last offset. The PHC half
of the gate property is ``ap_pps_edge_gated`` of ``tm_phc_chk``. None of these
assertions fired in the ``supervision`` suite (21 tests) and the ``servo``
suite (22 tests) of the CI run of section 2, and neither did the delivery and
stale-verdict assertions in the ``dup_table`` (40 tests) and ``dup_smoke`` (4
tests) suites of that run. A copy of ``tm_sup_table`` whose learns take the set of the
sweep index fired ``ap_mac_own_set`` in 8 of the 18 tests of the
``supervision`` suite. The other assertions were not run against planted
faults in simulation.
