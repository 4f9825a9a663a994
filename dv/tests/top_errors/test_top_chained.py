# =============================================================================
# test_top_chained.py : chained start bits on the stream ingresses
# =============================================================================
import random

import cocotb

import node_model as nm
import tm_topframes as tf
from tm_env import TopEnv
from tm_fabric import host_sideband
from tm_traffic import GROUP, PairPlan

PEER = bytes.fromhex("02BB00000043")


@cocotb.test()
async def test_stream_chained_start_bits(dut):
    """Chains of 3 to 5 pieces of 1 to 3 beats on s_il and s_host, each piece
    cut by the next start bit and the chain ended by a whole frame, among
    large frames on both streams and ring traffic, with the stream outputs
    held back. Every frame of the chain is checked against the node model
    with the checkers bound."""
    env = TopEnv(dut, seed=61)
    await env.start()
    env.il.gaps(0.1)
    env.host.gaps(0.1)
    env.il.backpressure(0.5)
    env.host.backpressure(0.5)
    rng = random.Random(61)
    src = bytes.fromhex("02EE000000A3")
    side = host_sideband(redundant=True, klass=1)
    ident = 770000
    chains = 0

    def chain(port):
        nonlocal ident, chains
        stream = env.il if port == nm.PORT_IL else env.host
        mac = src if port == nm.PORT_IL else env.own_mac
        pieces = [4 * rng.randint(1, 3) for _ in range(rng.randint(3, 5))]
        data = bytearray()
        offsets = []
        for size in pieces:
            ident += 1
            if data:
                offsets.append(len(data))
            data += tf.plain_frame(GROUP, mac, 64, ident)[:size]
        ident += 1
        offsets.append(len(data))
        data += tf.plain_frame(GROUP, mac, rng.choice((64, 200, 600)), ident)
        extra = {} if port == nm.PORT_IL else {"sideband": side, "extra_sideband": side}
        stream.send(bytes(data), extra_sof=tuple(offsets), **extra)
        chains += 1

    def whole(port, size):
        nonlocal ident
        ident += 1
        if port == nm.PORT_IL:
            env.il.send(tf.plain_frame(GROUP, src, size, ident))
        else:
            env.host.send(tf.plain_frame(GROUP, env.own_mac, size, ident), sideband=side)

    for round_number in range(12):
        for port in (nm.PORT_IL, nm.PORT_HOST):
            whole(port, 1500 if round_number % 3 == 0 else 300)
            chain(port)
            chain(port)
    plan = PairPlan([PEER], 30, 600, 2, first_seq=1200, ident_base=771000)
    plan.send(env)
    await env.wait_sources()
    await env.cycles(2000)
    await env.check("stream_chained_start_bits")

    # every cut piece is counted once at each port
    for port in (nm.PORT_IL, nm.PORT_HOST):
        wanted = env.model.counter_range(port, nm.CNT_BAD_PREAMBLE)
        assert wanted.low == wanted.high > 2 * 12 * 3, "stimulus: the model counts %s %s as %d..%d" % (
            nm.PORT_NAMES[port], nm.COUNTER_NAMES[nm.CNT_BAD_PREAMBLE], wanted.low, wanted.high)
