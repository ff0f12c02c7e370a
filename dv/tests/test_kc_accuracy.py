import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import kc_model as km
from kc_env import MEM_BASE, Client, Env, cycle_now
from kc_measure import (Feeder, Probe, SlotPool, burst_pauses, conditioned_spd, figure, float_error,
                        mixed_orders, read_l, spd_source)

COUNT = 1000
CONDITION_MAX = 1000.0
LSB_BOUND = 2.0
PASS_SHARE = 0.99
RING_SIZE = 64
STALL_JOBS = 30
STALL_RING = 16
STALL_GAP = 100


async def feed_until_done(env, feeder, total):
    feeder.start(interval=16)
    while feeder.running and sum(feeder.posted.values()) < total:
        await ClockCycles(env.dut.clk, 100)
    return await feeder.drain()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_random_accuracy(dut):
    env = Env(dut, 401)
    await env.reset()
    rng = env.rng
    pool = SlotPool()
    feeder = Feeder(env, pool)
    client = Client(env, 0, MEM_BASE, RING_SIZE)
    await client.configure()

    # conditioned matrices of every order
    matrices = []
    for _ in range(COUNT):
        matrices.append(conditioned_spd(rng, int(rng.integers(1, km.MAX_ORDER + 1)), CONDITION_MAX))
    inputs = {}

    def source():
        if len(inputs) == COUNT:
            return None
        a, frac, condition = matrices[len(inputs)]
        tag = len(inputs)
        inputs[tag] = (a, frac, condition)
        return pool.place(env, a, frac, tag)

    # distance from the float64 factor, read back before the slot is reused
    errors = {}

    def on_retire(_, job, seen):
        record = km.decode_record(seen)
        if record["status"] != km.DONE or job.result is None:
            return
        a, frac, _ = inputs[job.desc.user_tag]
        errors[job.desc.user_tag] = float_error(a, frac, record["lfrac"], read_l(env, job.desc))

    feeder.on_retire = on_retire
    feeder.add(client, source)
    await feed_until_done(env, feeder, COUNT)

    env.check(len(errors) == COUNT, f"{len(errors)} of {COUNT} matrices factored with DONE")
    misses = sorted(tag for tag, (error, _) in errors.items() if error > LSB_BOUND)
    for tag in misses:
        a, frac, condition = inputs[tag]
        error, (i, k) = errors[tag]
        env.log.info(f"miss: tag {tag} order {a.shape[0]} afrac {frac} condition {condition:.0f}: "
                     f"L[{i}][{k}] off by {error:.2f} LSB")
    share = 1 - len(misses) / max(len(errors), 1)
    worst = max((error for error, _ in errors.values()), default=0.0)
    figure("matrices within 2 LSB of float64", f"{100 * share:.2f} % ({len(misses)} misses of {len(errors)})",
           f">= {100 * PASS_SHARE:.0f} %")
    figure("largest error", f"{worst:.2f}", unit="LSB")
    conditions = np.array([condition for _, _, condition in matrices])
    figure("condition numbers", f"median {np.median(conditions):.0f}, largest {conditions.max():.0f}, "
           f"{int(np.sum(conditions > 100))} above 100")
    env.check(share >= PASS_SHARE, f"{len(misses)} of {len(errors)} matrices beyond {LSB_BOUND} LSB")

    env.check_memory("accuracy")
    env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_write_stalls_full_load(dut):
    env = Env(dut, 411)

    # long write-data stalls on top of the usual backpressure, so write
    # buffers fill and the sequencer has to hold issues
    env.memory.w.set_pause_generator(burst_pauses(411, (60, 400), (10, 120)))
    await env.reset()
    probe = Probe(env, units=False)
    pool = SlotPool()
    feeder = Feeder(env, pool, budget=6000)
    for index, weight in enumerate((3, 1, 2, 1)):
        client = Client(env, index, MEM_BASE + 32 * STALL_RING * index, STALL_RING)
        refused = await env.client_write(index, km.WEIGHT, weight, privileged=True)
        env.check(not refused, f"client {index}: WEIGHT refused")
        await client.configure()
        client_rng = np.random.default_rng([411, index])
        make = spd_source(env, pool, client_rng, mixed_orders(client_rng, 1, 16), 0x2000 * (index + 1),
                          frac=2 * int(client_rng.integers(0, 8)))
        remaining = [STALL_JOBS]

        def source(make=make, remaining=remaining):
            if remaining[0] == 0:
                return None
            remaining[0] -= 1
            return make()

        feeder.add(client, source)
    start = cycle_now()
    await feed_until_done(env, feeder, 4 * STALL_JOBS)
    end = cycle_now()

    # the stall has to reach the issue path for the run to mean anything
    issues = probe.series["issue"].cycles
    gaps = np.diff(np.array(issues)) if len(issues) > 1 else np.zeros(1)
    retired = sum(len(c.results) for c, _ in feeder.sources.values())
    figure("write-stall run", f"{retired} jobs in {end - start} cycles, "
           f"{probe.count('w_stall', start, end)} W stall cycles, longest issue gap {int(gaps.max())}, "
           f"{int(np.sum(gaps >= STALL_GAP))} gaps of {STALL_GAP} or more")
    env.check(retired == 4 * STALL_JOBS, f"{retired} of {4 * STALL_JOBS} jobs retired")
    env.check(gaps.max() >= STALL_GAP, f"issues never paused for {STALL_GAP} cycles, stall too weak")

    env.check_memory("write stalls")
    env.finish()
