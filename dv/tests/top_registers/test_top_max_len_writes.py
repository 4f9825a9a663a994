# =============================================================================
# test_top_max_len_writes.py : MAX_LEN raised around a stream grant
# =============================================================================
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import node_model as nm
import switch_model as sm
import tm_topframes as tf
from tm_env import TopEnv
from tm_queue_writes import KEPT_CELLS, PEER, cells, check_empty, split_free
from tm_review import queue_offset, queue_word, release_interlink, stall_interlink

SMALL_MAX_LEN = 128
LARGE_MAX_LEN = 1528
FILL_FRAME = 1000
TOP_OFF_FRAME = 300
# interface 4.5: two spare cells held by each of the other three writers
OTHER_SPARES = 6
GROUP = "01:00:5e:00:00:39"
FABRIC_SOURCE = bytes.fromhex("02EE00000039")
# a frame past its first beat at 4 bytes a cycle, with room for the ring egresses
FRAME_CYCLES = 1500


async def first_beat_offered(env):
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_il_tvalid.value) and int(dut.s_il_tuser.value) & 1:
            return env.now()


async def count_beats(env, counter):
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_il_tvalid.value) and int(dut.s_il_tready.value):
            counter[0] += 1


@cocotb.test()
async def test_max_len_raised_at_grant(dut):
    """Interface 4.3: MAX_LEN raised from 128 to 1,528 at each cycle around the grant of a waiting
    interlink frame of 1,524 bytes, with the pool full but for one precharge at 128 bytes. Each frame is
    handled with one value, so it is counted as oversize or sent whole after a precharge of its own
    length, never stalled inside the frame for cells it was not precharged."""
    env = TopEnv(dut, seed=3811)
    await env.start()
    name = "max_len_raised_at_grant"

    # no reservation, so every cell outside the kept ones is pool
    for egress in range(4):
        await env.write(queue_offset(egress, 7), queue_word(0, 0x7FF))
    pool = sm.NCELL - KEPT_CELLS

    # ring A fills the pool behind the stopped interlink, leaving one small precharge
    stall_interlink(env)
    ring_a = env.rings[nm.PORT_A]
    fill = pool // cells(FILL_FRAME - 4)
    for seq in range(fill):
        ring_a.send(tf.hsr_frame(env.own_mac, PEER, seq, 0, FILL_FRAME, 3811000 + seq), ident=(name, "fill", seq))
    ring_a.send(tf.hsr_frame(env.own_mac, PEER, fill, 0, TOP_OFF_FRAME, 3811000 + fill), ident=(name, "fill", fill))
    await env.wait_sources()
    await env.cycles(200)
    await env.write("MAX_LEN", SMALL_MAX_LEN)
    stored = fill * cells(FILL_FRAME - 4) + cells(TOP_OFF_FRAME - 4)
    precharge = 2 * cells(SMALL_MAX_LEN - 4)
    big = cells(LARGE_MAX_LEN - 4)
    assert precharge <= pool - stored < precharge + cells(TOP_OFF_FRAME - 4), \
        "stimulus: %d pool cells left beside a precharge of %d" % (pool - stored, precharge)
    free_now, _ = split_free(await env.read("BUF_FREE"))
    assert free_now == sm.NCELL - stored, "BUF_FREE shows %d free cells, %d expected" % (free_now, sm.NCELL - stored)
    assert free_now - OTHER_SPARES < big, "stimulus: %d free cells hold a frame of %d" % (free_now, big)

    # one frame for each delay of the write after its first beat is offered
    outcomes = {}
    for delay in range(12):
        ident = 3812000 + delay
        await env.write("MAX_LEN", SMALL_MAX_LEN)
        await env.cycles(20)
        offered = cocotb.start_soon(first_beat_offered(env))
        env.il.send(tf.plain_frame(GROUP, FABRIC_SOURCE, LARGE_MAX_LEN - 4, ident), ident=(name, "stream", delay))
        start = await offered
        beats = [0]
        counter = cocotb.start_soon(count_beats(env, beats))
        while env.now() < start + delay:
            await env.cycles(1)
        response = await env.write("MAX_LEN", LARGE_MAX_LEN)
        await env.cycles(FRAME_CYCLES)
        counter.cancel()
        if env.il.idle():
            outcomes[ident] = "ended"
        elif beats[0] == 0:
            # still held at its first beat for a precharge of 2,000 bytes: the old value lets it in
            outcomes[ident] = "waited"
            await env.write("MAX_LEN", SMALL_MAX_LEN)
        env.log.info("%s: write %d cycles after the first beat's offer (response at +%d), %d beats taken: %s",
                     name, delay, response - start, beats[0], outcomes.get(ident, "stalled inside the frame"))
        assert ident in outcomes, "frame %d stalled inside itself for %d cycles after MAX_LEN moved %d cycles " \
            "after its first beat was offered" % (ident, FRAME_CYCLES, delay)
        await env.wait_sources(limit=FRAME_CYCLES)

    release_interlink(env)
    await env.write("MAX_LEN", nm.REG_BY_OFFSET[nm.REG["MAX_LEN"]].reset)
    await env.drain()

    # every frame handled with one value: oversize, or sent whole to both rings
    observed = env.observed()
    whole = {}
    for egress in (nm.PORT_A, nm.PORT_B):
        for frame in observed[egress]:
            ident = tf.ident_of(frame.data)
            if ident in outcomes and not frame.bad:
                whole.setdefault(ident, []).append(egress)
    oversize = await env.read_counter(nm.PORT_IL, nm.CNT_OVERSIZE)
    sent = sorted(ident for ident, ports in whole.items() if sorted(ports) == [nm.PORT_A, nm.PORT_B])
    env.log.info("%s: %d frames sent whole, %d oversize of %d", name, len(sent), oversize, len(outcomes))
    assert len(sent) + oversize == len(outcomes), "%d sent whole and %d oversize of %d frames (%s)" \
        % (len(sent), oversize, len(outcomes), whole)
    delivered = [f for f in observed[nm.PORT_IL] if not f.bad]
    assert len(delivered) == fill + 1, "%d ring frames delivered on the interlink, %d stored" % (len(delivered),
                                                                                                  fill + 1)
    await check_empty(env)
