import itertools

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import kc_model as km
import kc_stimulus as st
from kc_env import DOT_UNITS, MEM_BASE, Client, Env, cycle_now, stretched
from kc_measure import (Feeder, Probe, at_count, compact_pool, figure, mixed_orders, set_weight, spd_source,
                        steady_memory)

SEED = 301
LOAD_WEIGHTS = (4, 2, 1)
IDLE = 3
LOAD_RING = 64
IDLE_RING = 8
ORDER = 16
WARM_UP = 1500
PHASES = 10
PHASE_STEP = 23
BOUND = 1.5
BUDGET = stretched(6000)

# the bound is that of the full block, a reduced build only prints its figures
CHECKED = DOT_UNITS == km.DOT_UNITS


async def timed_job(env, probe, feeder, client, pool, a, tag):
    """Post one job on a quiet client and return doorbell-to-record cycles."""
    async with feeder.lock:
        client.post(pool.place(env, a, 0, tag))
        address = client.pending[-1][1]
        before = cycle_now()
        await client.ring_doorbell()
    await ClockCycles(env.dut.clk, 1)
    doorbells = [c for c, index, _ in probe.tail_writes if index == client.index and c >= before]
    env.check(bool(doorbells), f"doorbell of client {client.index} not seen")
    start = doorbells[0] if doorbells else before

    # record data beat on the bus
    end = probe.record_cycle(client.index, address, start)
    while end is None:
        if cycle_now() - start > BUDGET:
            env.error(f"tag 0x{tag:04x}: no record within {BUDGET} cycles")
            return None
        await ClockCycles(env.dut.clk, 2)
        end = probe.record_cycle(client.index, address, start)

    # retire it so the result is checked
    retired = len(client.results)
    while client.pending:
        async with feeder.lock:
            await client.sync_head()
        if client.pending:
            if cycle_now() - end > BUDGET:
                env.error(f"tag 0x{tag:04x}: HEAD did not pass the record")
                return None
            await ClockCycles(env.dut.clk, 20)
    for job, _ in client.results[retired:]:
        pool.release(job.desc.a_addr)
    return end - start


async def next_boundary(dut, probe, client):
    seen = probe.record_counts[client]
    while probe.record_counts[client] == seen:
        await ClockCycles(dut.clk, 1)


@cocotb.test(timeout_time=stretched(300), timeout_unit="us")
async def test_idle_client_latency(dut):
    env = Env(dut, SEED)
    steady_memory(env)
    await env.reset()
    probe = Probe(env, units=False)
    pool = compact_pool()
    feeder = Feeder(env, pool)
    rng = env.rng

    # three loaded clients and the idle one
    loaded = []
    for index, weight in enumerate(LOAD_WEIGHTS):
        client = Client(env, index, MEM_BASE + 32 * LOAD_RING * index, LOAD_RING)
        await set_weight(env, index, weight)
        await client.configure()
        loaded.append(client)
    idle = Client(env, IDLE, MEM_BASE + 32 * LOAD_RING * len(LOAD_WEIGHTS), IDLE_RING)
    await set_weight(env, IDLE, 1)
    await idle.configure()
    a = st.good_spd(rng, ORDER, 0)
    tags = itertools.count(0xE000)

    # same job on an otherwise idle engine
    reference = await timed_job(env, probe, feeder, idle, pool, a, next(tags))
    env.check(reference is not None, "idle-engine latency not measured")
    reference = reference or 1
    figure(at_count("idle-engine latency"), reference, unit="cycles")
    limit = BOUND * reference

    # injection phases under mixed load
    for client in loaded:
        load_rng = np.random.default_rng([SEED, client.index])
        feeder.add(client, spd_source(env, pool, load_rng, mixed_orders(load_rng, 4, 16),
                                      0x1000 * (client.index + 1)))
    feeder.start()
    await ClockCycles(dut.clk, WARM_UP)
    latencies = []
    for phase in range(PHASES):
        await next_boundary(dut, probe, 0)
        if phase:
            await ClockCycles(dut.clk, phase * PHASE_STEP)
        latency = await timed_job(env, probe, feeder, idle, pool, a, next(tags))
        if latency is not None:
            latencies.append(latency)
            env.log.info(f"phase {phase} (offset {phase * PHASE_STEP}): {latency} cycles")
    await feeder.drain()
    worst = max(latencies, default=0)
    figure(at_count("worst loaded latency"),
           f"{worst} cycles, {worst / reference:.2f} x idle over {len(latencies)} phases",
           f"<= {limit:.0f} cycles" if CHECKED else None)
    env.check(len(latencies) == PHASES, f"{len(latencies)} of {PHASES} phases measured")
    if CHECKED:
        env.check(worst <= limit, f"worst loaded latency {worst} cycles, limit {limit:.0f}")

    # rings headed by an order-16 job and many order-1 jobs
    for client in loaded:
        head_rng = np.random.default_rng([SEED, 10 + client.index])
        orders = itertools.chain([ORDER], itertools.repeat(1))
        feeder.set_source(client, spd_source(env, pool, head_rng, lambda it=orders: next(it),
                                             0x1000 * (client.index + 5)))
    started = [len(probe.starts[client.index].cycles) for client in loaded]
    async with feeder.lock:
        for client, source in feeder.sources.values():
            await feeder.top_up(client, source)
    feeder.start()

    # inject once every head job holds a slot
    waited = cycle_now()
    while any(len(probe.starts[c.index].cycles) == n for c, n in zip(loaded, started)):
        if cycle_now() - waited > BUDGET:
            env.error("order-16 head jobs never entered a slot")
            break
        await ClockCycles(dut.clk, 1)
    latency = await timed_job(env, probe, feeder, idle, pool, a, next(tags))
    await feeder.drain()
    latency = latency or 0
    figure(at_count("latency behind order-1 queues"), f"{latency} cycles, {latency / reference:.2f} x idle",
           f"<= {limit:.0f} cycles" if CHECKED else None)
    if CHECKED:
        env.check(latency <= limit, f"latency behind order-1 queues {latency} cycles, limit {limit:.0f}")

    env.check_memory("latency")
    await env.check_dot_units()
    env.finish()
