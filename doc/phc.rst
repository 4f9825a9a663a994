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
the unit of the correctionField. This release holds ``pps_out`` low.

The counter is a three-stage skewed pipeline: the fraction stage, the
nanosecond stage with its second wrap, and the second stage, each one cycle
behind the previous. The bus stage realigns the fields. The counter runs
three cycles ahead of the bus, and the bus timing below includes this, so
that ``time_bus`` is the PHC time of the cycle in which it is seen.

2. Ports
========

The ports of ``tm_phc`` are listed below.

=================  =====  =====  ==============================================================
Port               Dir    Width  Function
=================  =====  =====  ==============================================================
``clk``, ``rst``   in     1      clock, synchronous active-high reset
``cfg_addend``     in     40     {ns 8, 2^-32 ns 32} added every cycle, nominal {3, 0x33333333}
``set_valid``      in     1      set request
``set_sec``        in     48     seconds to set
``set_ns``         in     32     nanoseconds to set, below 10^9
``step_valid``     in     1      step request, ignored when ``set_valid`` is high
``step_sec``       in     32     signed seconds to add
``step_ns``        in     32     nanoseconds to add, 0 to 999,999,999
``time_bus``       out    96     {sec 48, ns 32, 2^-16 ns 16}
``raw_bus``        out    64     {ns modulo 2^48, 2^-16 ns 16}
``pps_out``        out    1      low in this release
=================  =====  =====  ==============================================================

3. Timing
=========

Let V(c) be the counter value of cycle c, with a 32-bit fraction. In the
first cycle r after reset V(r) = 0, and from there

* V(c+1) = {``set_sec``, ``set_ns``, 0} when ``set_valid`` is high in cycle c,
* V(c+1) = V(c) + ``cfg_addend`` + (``step_sec``, ``step_ns``) when
  ``step_valid`` is high in cycle c,
* V(c+1) = V(c) + ``cfg_addend`` otherwise,

where the addition carries the fraction into the nanoseconds, and the
nanoseconds into the seconds each time they reach 10^9 (at most twice in a
step). The seconds wrap modulo 2^48. ``time_bus`` in cycle c is V(c-3) with
the fraction cut to its upper 16 bits, and it is zero in reset and in the
first three cycles after it.

A set presented in cycle t is therefore on ``time_bus`` exactly in cycle t+4,
and the following cycle shows it advanced by one addend. A step presented in
cycle t appears between cycles t+3 and t+4, and so does the ``cfg_addend``
value of cycle t.

The raw time R follows the same rule without set and step, its nanoseconds
wrapping modulo 2^48, and ``raw_bus`` in cycle c is R(c-3).

4. Verification
===============

The ``phc`` suite (6 tests) drives the clock from a random two-state initial
state and compares ``time_bus`` and ``raw_bus`` with a Python model of
section 3 in every cycle. It covers the nominal addend, random addend trims,
a set just below a second and at the 48-bit second wrap, the set timing
rule, positive and negative steps back to back with sets, double second
carries in one step, and a reset while counting followed by a step in the
first cycle after it. The bound checker asserts that the nanoseconds on
``time_bus`` stay below 10^9 and that ``pps_out`` stays low.

A synthesis run against the ASAP7 slow-corner cells met the 3.2 ns clock.
It is an estimate before placement, not a sign-off result.
