# =============================================================================
# test_top_mix.py : random traffic on every port against the model
# =============================================================================
import os
import random

import cocotb

import node_model as nm
from tm_env import TopEnv, report
from tm_traffic import random_round


async def wait_sent(env):
    # a round of maximum frames with skew 64 keeps a ring input busy for up to 150,000 cycles
    await env.wait_sources(limit=400000)


MIX_SEEDS = {"alder": 11, "birch": 23, "cedar": 37}
MIX_ROUNDS = 4


async def random_mix(env, seed, rounds, name):
    rng = random.Random(seed)
    env.il.backpressure(rng.uniform(0.05, 0.25))
    env.il.gaps(rng.uniform(0.0, 0.2))
    env.host.backpressure(rng.uniform(0.0, 0.5))
    env.host.gaps(rng.uniform(0.0, 0.2))
    for number in range(rounds):
        random_round(env, rng, number, 10000000 + 1000000 * number)
        await wait_sent(env)
        await env.cycles(rng.randint(0, 400))
    board = await env.check(name)
    errors = {index: sum(env.model.counter_range(port, index).low for port in (nm.PORT_A, nm.PORT_B))
              for index in (nm.CNT_FCS_ERROR, nm.CNT_LENGTH_ERROR)}
    lines = ["Random mix %s: %d rounds, %d ring frames (%d FCS errors, %d length errors), %d interlink and "
             "%d host frames offered; delivered %d, forwarded %d and %d, %d to the host"
             % (name, rounds, sum(len(r.sent) for r in env.rings.values()), errors[nm.CNT_FCS_ERROR],
                errors[nm.CNT_LENGTH_ERROR], len(env.il.sent), len(env.host.sent),
                len(board.matched(nm.PORT_IL)), len(board.matched(nm.PORT_A)), len(board.matched(nm.PORT_B)),
                len(board.matched(nm.PORT_HOST)))]
    report(env.log, name, lines)


@cocotb.parametrize(name=list(MIX_SEEDS))
@cocotb.test()
async def test_random_mix(dut, name):
    """Bounded random mix on every port with errors, wrong LSDU sizes, backpressure and all classes."""
    seed = MIX_SEEDS[name]
    env = TopEnv(dut, seed=seed)
    await env.start()
    await random_mix(env, seed, MIX_ROUNDS, "random_mix_%s" % name)


@cocotb.test(skip=not os.environ.get("TM_SOAK"))
async def test_random_soak(dut):
    """Long random mix on every port; runs only with TM_SOAK set (its value is the seed)."""
    seed = int(os.environ.get("TM_SOAK", "1") or 1)
    env = TopEnv(dut, seed=seed)
    await env.start()
    await random_mix(env, seed, int(os.environ.get("TM_SOAK_ROUNDS", "40")), "random_soak_%d" % seed)
