# =============================================================================
# tm_clock.py : testbench clock started in the simulator
# =============================================================================
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadWrite


def start_clock(signal, period, unit):
    """Free-running clock toggled by the simulator, high first.

    The simulator's clock writes its first level at once, while the writes of
    a test wait for the read-write phase. The clock is therefore started in
    that phase, so that a first rising edge sees the reset and inputs that the
    test drove before it, as it did with the clock task of cocotb.
    """
    async def start():
        await ReadWrite()
        Clock(signal, period, unit=unit, impl="gpi").start()

    return cocotb.start_soon(start())
