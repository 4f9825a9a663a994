.. =============================================================================
.. phc.rst : PTP hardware clock datasheet
.. =============================================================================

########################
PTP hardware clock (PHC)
########################

1. Design
=========

``tm_phc`` keeps the PTP time as 48-bit seconds, 32-bit nanoseconds below
10^9 and a 32-bit fraction of a nanosecond. A second counter, the raw time,
holds nanoseconds modulo 2^48 and its own fraction. Both advance every cycle
by ``cfg_addend``, and only the PTP time can be set or stepped, so residence
and peer-delay intervals taken from the raw time cannot be corrupted by the
host. Both are published on registered buses with 16 fraction bits, which is
the unit of the correctionField. The unit also drives the PPS output and
timestamps edges on three capture inputs.

The counter is a three-stage skewed pipeline: the fraction stage, the
nanosecond stage with its second wrap, and the second stage, each one cycle
behind the previous. The bus stage realigns the fields. The counter runs
three cycles ahead of the bus, and the bus timing below includes this, so
that ``time_bus`` is the PHC time of the cycle in which it is seen.

The second stage adds a step's seconds to a copy of the seconds one cycle
before the step reaches it, so the seconds loop itself only adds the
nanosecond wraps (0 to 2, or up to 4 in the step's cycle). That keeps the
48-bit add of the step out of the loop, which was the thinnest path of the
engine. The copy holds only while a step reaches the unit at least two
cycles after a set or another step. The register block spaces host commands
at least two cycles apart, the host cannot set or step while the servo owns
the clock, and the servo steps once a round. The bound checker asserts the
spacing.

The nanosecond stage knows three cycles in advance that the bus will show a
new second. A tick is raised there when the nanoseconds wrap and the request
that formed the value was neither a set nor a step, and it is delayed by two
registers so that ``pps_out``, itself a register, rises in exactly the cycle
in which ``time_bus`` first shows the new second. A 28-bit down counter
holds the pulse for ``cfg_pps_width`` cycles.

While ``srv_active`` is high the servo owns the clock: its addend replaces
``cfg_addend``, its steps are taken, and host sets and steps are ignored.
While it is low the servo's inputs are ignored. The addend source is chosen
into a register ahead of the counter, so the fraction adder sees one flop at
its input as before and the counter path gains no multiplexer. Host and
servo steps share the existing step staging, each gated by ``srv_active``,
so the two can never be merged into one request. The nanosecond increment of
each owner, also less one and two seconds, is formed separately and
``srv_active`` selects the finished sum, because the input has a large
fan-out and the unit alone gives it the full port delay.

The capture inputs ``cap_in`` (``event_in[0]``, ``event_in[1]`` and
``pps_in``) pass through one ``tm_sync_2ff`` of three bits in the
submodule ``tm_phc_capture``. A rising edge is detected on the synchronized
level one cycle after the clock edge that first sampled the input high, and
it stores the bus time of the cycle that clock edge opened, which is kept
in a one-cycle delay register. Each input has a FIFO of four entries in
flops with its own pointers and count.

2. Ports
========

The ports of ``tm_phc`` are listed below.

===================  =====  =====  ==============================================================
Port                 Dir    Width  Function
===================  =====  =====  ==============================================================
``clk``, ``rst``     in     1      clock, synchronous active-high reset
``cfg_addend``       in     40     {ns 8, 2^-32 ns 32} added every cycle, nominal {3, 0x33333333}
``set_valid``        in     1      set request
``set_sec``          in     48     seconds to set
``set_ns``           in     32     nanoseconds to set, below 10^9
``step_valid``       in     1      step request, ignored when ``set_valid`` is high
``step_sec``         in     32     signed seconds to add
``step_ns``          in     32     nanoseconds to add, 0 to 999,999,999
``time_bus``         out    96     {sec 48, ns 32, 2^-16 ns 16}
``raw_bus``          out    64     {ns modulo 2^48, 2^-16 ns 16}
``cfg_clock_state``  in     2      ``CLOCK_STATE``, the PPS gate opens at 1 and 2
``cfg_pps_enable``   in     1      ``PPS_CTRL`` bit 0
``cfg_pps_width``    in     28     pulse width in cycles, 0 makes no pulse
``pps_out``          out    1      PPS output, registered
``cap_in``           in     3      asynchronous {``pps_in``, ``event_in[1]``, ``event_in[0]``}
``cap_pop``          in     3      remove the head entry of input i, ignored when it is empty
``cap_count``        out    9      entries of input i at bits 3i+2:3i, 0 to 4
``cap_head``         out    288    head entry of input i at bits 96i+95:96i, as ``time_bus``
``ev_cap_overflow``  out    3      one-cycle pulse, an edge of input i was lost to a full FIFO
``srv_active``       in     1      the servo owns the addend and the steps
``srv_addend``       in     40     servo addend, as ``cfg_addend``
``srv_step_valid``   in     1      servo step request, taken while ``srv_active`` is high
``srv_step_sec``     in     32     signed seconds of the servo step
``srv_step_ns``      in     32     nanoseconds of the servo step, 0 to 999,999,999
``pps_cap_valid``    out    1      one-cycle pulse, a ``pps_in`` capture enters its FIFO
``pps_cap_time``     out    96     its captured time, as ``time_bus``
===================  =====  =====  ==============================================================

The head entry of an empty FIFO is not defined, and the register block reads
it as zero.

3. Timing
=========

Let V(c) be the counter value of cycle c, with a 32-bit fraction. In the
first cycle r after reset V(r) = 0, and from there

* V(c+1) = {``set_sec``, ``set_ns``, 0} when ``set_valid`` is high and
  ``srv_active`` low in cycle c,
* V(c+1) = V(c) + N(c) + (``step_sec``, ``step_ns``) when ``step_valid`` is
  high and ``srv_active`` low in cycle c, or with the ``srv_step_*`` values
  when ``srv_step_valid`` and ``srv_active`` are high,
* V(c+1) = V(c) + N(c) otherwise,

where N(c) is ``srv_addend`` of cycle c-1 if ``srv_active`` was high then,
and ``cfg_addend`` of cycle c-1 otherwise,

where the addition carries the fraction into the nanoseconds, and the
nanoseconds into the seconds each time they reach 10^9 (at most twice in a
step). The seconds wrap modulo 2^48. ``time_bus`` in cycle c is V(c-3) with
the fraction cut to its upper 16 bits, and it is zero in reset and in the
first three cycles after it.

A set presented in cycle t is therefore on ``time_bus`` exactly in cycle t+4,
and the following cycle shows it advanced by one addend. A step presented in
cycle t appears between cycles t+3 and t+4, and so does the addend
presented in cycle t-1.

The raw time R follows the same rule without set and step, its nanoseconds
wrapping modulo 2^48, and ``raw_bus`` in cycle c is R(c-3).

4. PPS output
=============

Cycle c is a tick when the seconds of V(c-3) differ from those of V(c-4)
and neither a set nor a step was taken in cycle c-4, so the
tick is the first cycle whose ``time_bus`` shows a second reached by
counting. The wrap of the 48-bit seconds counts as a new second. The pulse
rules at the unit's ports are the following.

* A pulse starts in tick cycle c when, in cycle c-1, ``cfg_pps_enable`` is
  high, ``cfg_clock_state`` is 1 or 2 and ``cfg_pps_width`` is not zero.
* ``pps_out`` is then high from cycle c to cycle c + W - 1, where W is
  ``cfg_pps_width`` of cycle c-1. A later change of the width or the gate
  does not shorten or lengthen it.
* A tick that starts a pulse while one is high restarts the width from that
  tick.
* Reset drives ``pps_out`` low at once and clears the remaining width, so a
  pulse cut by reset does not resume. The clock holds at zero through reset
  and restarts from zero after it, so the first tick after reset is the first
  second that it reaches by counting from zero.

The gate inputs come straight from the register block's flops, so a new
``PPS_CTRL`` or ``CLOCK_STATE`` value first seen in cycle t gates the ticks
from cycle t + 1 on.

5. Event capture
================

An edge of input i is the pair of a low sample and a high sample taken by
``tm_sync_2ff`` at two consecutive clock edges. Let k be the cycle opened by
the clock edge of the high sample. The edge is then detected in cycle k+1,
the entry holds ``time_bus`` of cycle k, and ``cap_count`` shows it in
cycle k+2. The captured time is therefore the PTP time of the first clock
edge that sampled the input high, at most one period after the input rose.

A pop in cycle t removes the head entry, and ``cap_count`` and ``cap_head``
show the result in cycle t+1. A pop and a detected edge in one cycle are
both served, also when the FIFO is full, and the new entry goes behind the
head. A detected edge that finds the FIFO full without a pop is lost, and
``ev_cap_overflow`` of its input is high in the following cycle. After
reset, an input that was high is not captured until it has been seen low.

Each ``pps_in`` capture that enters its FIFO also pulses ``pps_cap_valid``
in cycle k+1, with ``pps_cap_time`` the time of cycle k that the entry takes.
An edge lost to a full FIFO makes no pulse, so the servo's PPS source depends
on the host keeping that FIFO from filling.
The earliest edge that can be captured has its low sample at the first clock
edge that samples ``rst`` low.

6. Verification
===============

The ``phc`` suite drives the clock from a random two-state initial state and
compares ``time_bus``, ``raw_bus``, ``pps_out``, ``cap_count``, the head
entries and ``ev_cap_overflow`` with the Python model of sections 3 to 5
(``dv/model/phc_model.py``) in every cycle. The capture inputs are driven
from coroutines at random picosecond phases that never coincide with a
clock edge, and the expected entry is the model's time of the cycle opened
by the first clock edge after the input rose. The bench applies each addend to
the model one cycle after it drives it, and holds the servo inputs low. The
14 tests are listed below.

=================================  ==============================================================
Test                               Cases
=================================  ==============================================================
``nominal_count``                  nominal addend from reset, bus value checked by hand
``addend_trims``                   random addends changed every few cycles
``set_and_second_wrap``            set below a second, 48-bit second wrap, set after reset
``set_exact_cycle``                a set is on the bus exactly four cycles later
``steps``                          steps of both signs mixed with sets, double carries
``reset_mid_run``                  reset while counting, step in the first cycle after it
``pps_counted_seconds``            21 seconds at the nominal addend and trimmed by up to 99 ppm,
                                   each reached 900, 3 and 1 ns after a set
``pps_set_and_step``               set onto a second, steps across seconds, a step in the cycle
                                   of a second and the cycle before, random sets and steps
``pps_widths_and_gate``            widths 0, 1, 2, 7 and 250, every gate input closed mid-pulse,
                                   opened 0 to 5 cycles before a tick, width changed mid-pulse,
                                   restart of a pulse by a new second
``pps_reset_mid_pulse``            reset while the pulse is high, a full pulse after it
``capture_random_phase``           180 edges on three inputs with random pops, FIFOs overflowing
``capture_full_and_overflow``      four entries and two lost edges per input, pops in the cycles
                                   around a capture on two inputs at once
``capture_same_cycle_and_reset``   all inputs in one cycle, reset with entries queued and an
                                   input held high through it
``servo_ports``                    servo inputs ignored while inactive, servo addends and steps
                                   while active with host sets and steps ignored, a servo step
                                   onto a second makes no PPS edge, ``pps_in`` captures passed to
                                   the servo as they enter the FIFO, none while it is full
=================================  ==============================================================

Every pulse of the PPS tests is also checked to rise with a bus time less
than 8 ns past a whole second, independently of the model. Two faults put
into the RTL by hand (the tick delayed one cycle less, and the capture
taking the current bus time) each failed at least three of these tests. The
bound checker asserts that the nanoseconds on ``time_bus`` stay below 10^9,
that ``pps_out`` rises only when the bus seconds change and the request four
cycles before was neither a set nor a step, that it is low after a reset
cycle, that no FIFO holds more than four entries or changes by more than
one entry a cycle, and that an overflow pulse follows two cycles of a full
FIFO without a pop.

Synthesis of the unit alone at the ASAP7 slow corner
(``make synth-tm_phc``) meets the 3.2 ns clock with 7,751 cells at commit
``ed3f9cd``, whose ``tm_phc`` sources are those of the final release-3 RTL. The results are listed below. They are estimates before
placement, not sign-off results.

===========================  =======  =================================================
Measure                      Slack    Worst path
===========================  =======  =================================================
netlist                      110 ps   ``cfg_pps_width`` through the width test of a
                                      pulse start into ``pps_left_reg``
register to register         620 ps   ``ns_reg`` through the nanosecond adders
layout estimate              192 ps   ``srv_active`` through the step operand select
                                      into the nanosecond staging
===========================  =======  =================================================

The worst netlist and estimate paths start at ports, which the port
constraints give 40 % of the period. In the top ``srv_active`` and ``cfg_addend`` come from registers.
The addend register removed the earlier worst path, from ``cfg_addend``
through the fraction add.
