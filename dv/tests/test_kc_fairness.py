import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from kc_env import MEM_BASE, Client, Env, cycle_now
from kc_measure import Feeder, Probe, compact_pool, figure, mixed_orders, set_weight, spd_source, steady_memory

SEED = 201
WEIGHTS = (4, 2, 1, 1)
RING_SIZE = 64
WARM_UP = 1500
WINDOW = 20000
TOLERANCE = 0.05


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_weighted_issue_share(dut):
    env = Env(dut, SEED)
    steady_memory(env)
    await env.reset()
    probe = Probe(env, units=False)
    pool = compact_pool()
    feeder = Feeder(env, pool)

    # four saturating clients
    for index, weight in enumerate(WEIGHTS):
        client = Client(env, index, MEM_BASE + 32 * RING_SIZE * index, RING_SIZE)
        await set_weight(env, index, weight)
        await client.configure()
        rng = np.random.default_rng([SEED, index])
        source = spd_source(env, pool, rng, mixed_orders(rng, 4, 16), 0x1000 * (index + 1), frac=2 * index)
        feeder.add(client, source)
    feeder.start(interval=32)

    # measurement window after the warm-up
    await ClockCycles(dut.clk, WARM_UP)
    start = cycle_now()
    await ClockCycles(dut.clk, WINDOW)
    end = cycle_now()
    await feeder.drain()

    counts = [probe.issues[c].count(start, end) for c in range(len(WEIGHTS))]
    total = sum(counts)
    env.check(total > 0, "no dot-array issue in the window")
    figure("issue cycles in window", f"{total} of {end - start}")
    figure("W channel utilisation in window", f"{100 * probe.utilisation('w', start, end):.1f} %")
    for c, weight in enumerate(WEIGHTS):
        share = counts[c] / max(total, 1)
        ratio = share / (weight / sum(WEIGHTS))
        starts = probe.starts[c].count(start, end)
        figure(f"client {c} weight {weight} issue share",
               f"{counts[c]} issues, {starts} matrices, ring never below "
               f"{feeder.lowest_level(c, start, end)} entries, ratio {ratio:.3f}",
               f"{1 - TOLERANCE:.2f} to {1 + TOLERANCE:.2f}")
        env.check(abs(ratio - 1) <= TOLERANCE,
                  f"client {c} weight {weight}: {counts[c]} of {total} issues, ratio {ratio:.3f}")

    env.check_memory("fairness")
    env.finish()
