# =============================================================================
# test_servo_cover.py : servo disabled while it is locking
# =============================================================================
import cocotb

from servo_bench import A, B, ServoBench

NS16 = 1 << 16
KP = (0xF000 | (3 << 16))
KI = (0xFF00 | (6 << 16))
SETTLE = 900


@cocotb.test()
async def disable_while_locking(dut):
    """SERVO_CTRL bit 0 cleared in LOCKING, before the lock counter is reached, then enabled again."""
    bench = ServoBench(dut, seed=41)
    await bench.start()
    await bench.configure(ctrl=0x7, KP=KP, KI=KI, LOCK_COUNT=50)
    seq = 30
    for _ in range(3):
        offset = bench.rng.randrange(-40 * NS16, 40 * NS16)
        await bench.sample(A, seq, offset)
        await bench.sample(B, seq, offset - 2 * NS16)
        await bench.wait(SETTLE)
        seq += 1
    await bench.check("locking")
    assert bench.model.transitions[-1] == ("FREE_RUN", "LOCKING"), "stimulus: not in LOCKING"

    await bench.write("SERVO_CTRL", 0x6)
    await bench.wait(20)
    await bench.check("disabled in LOCKING")
    assert bench.model.transitions[-1] == ("LOCKING", "FREE_RUN"), "stimulus: not disabled in LOCKING"

    # enabled again, the servo starts from FREE_RUN with a cleared integral
    await bench.write("SERVO_CTRL", 0x7)
    offset = bench.rng.randrange(-40 * NS16, 40 * NS16)
    await bench.sample(A, seq, offset)
    await bench.sample(B, seq, offset + NS16)
    await bench.wait(SETTLE)
    await bench.check("enabled again")
    assert bench.state_changes == len(bench.model.transitions), "%d state-change events, %d changes" % (
        bench.state_changes, len(bench.model.transitions))
