# =============================================================================
# test_dup_sweep.py : sweep restart with a request at the pins
# =============================================================================
import cocotb

import dup_model as dm
from test_dup_interlink import SRC, SWEEP_LIMIT, A, B, Harness


@cocotb.test()
async def sweep_start_with_request_waiting(dut):
    """A sweep started in the cycle a LOOKUP is presented: the request is
    taken only after the sweep has ended and is judged against the empty
    table, so nothing learned before the sweep is seen."""
    h = Harness(dut)
    await h.start()
    await h.lookup("before the sweep", A, SRC + 21, 1)
    await h.fate(A, True)

    h.sweep = True
    h.request[B] = (SRC + 21, 1)
    h.accepted[B] = None
    start = h.cycle
    await h.tick()
    for _ in range(SWEEP_LIMIT):
        if h.accepted[B] is not None:
            break
        await h.tick()
    low = [c for c in h.init_low if c >= start]
    if not low:
        h.errors.append("init_done never fell after the sweep start")
    elif h.accepted[B] is None or h.accepted[B] <= max(low):
        h.errors.append("LOOKUP taken at %s, before the sweep ended at %d" % (h.accepted[B], max(low)))

    # the sweep left the table empty: the copy on B of the number A had
    # before the sweep is new, and a later copy of it on A is in the window
    h.model = dm.DupModel(aging=0, suppress_age=4)
    h.model.next_gen[A] = 1
    h.model.next_gen[B] = 0
    expected = h.model.lookup(B, SRC + 21, 1, h.cycle)
    await h.verdict("waited through the sweep", B, expected)
    await h.fate(B, True)
    await h.lookup("copy on A after the sweep", A, SRC + 21, 1)
    await h.fate(A, True)
    h.finish()
