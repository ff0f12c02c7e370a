import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import kc_model as km
from kc_env import cycle_now
from kc_measure import Feeder, QrShareProbe, check_loaded, figure, set_weight, waiting
from kc_qr_env import STALL_BUDGET, QrClient, arena_limited
from test_kc_qr_perf import SHARE_BOUNDS, WARM_UP, WINDOW, enable, probed_env, shaped_tasks
from test_kc_qr_traffic import SlotProbe, finish

SEED = int(os.environ.get("QR_SHARING_SEED", "1401"))

RING = 32

IDLE_CLIENT = 1
IDLE_WEIGHT = 15

# a ring of 32 entries left the weight-4 client of three without waiting jobs. The 47 open entries of this one
# stay below the 48 tags one client may hold, and a job is posted once retired jobs leave room for it in the arena.
THREE_CLIENT_RING = 48

OLD_WEIGHTS = (4, 2, 1, 1)
NEW_WEIGHTS = (1, 1, 2, 4)
STEP = 2000
STEPS_BEFORE = 4
STEPS_AFTER = 16
STEP_BOUNDS = (0.90, 1.10)
SETTLE_LIMIT = 20000

# settling time after a weight write, interface specification section "Weight changes"
WEIGHT_SETTLE = 76000


async def saturated(dut, seed, weights, idle=None, ring=RING):
    """Clients other than idle kept full with mixed shapes and opcodes, after the warm-up."""
    env, probe = await probed_env(dut, seed)
    slots = SlotProbe(env)
    sharing = QrShareProbe(env)
    clients = [QrClient(env, c, ring) for c in range(km.NUM_CLIENTS) if c != idle]
    for c, weight in enumerate(weights):
        await set_weight(env, c, weight)
    await enable(env, clients)

    feeder = Feeder(env, None, budget=STALL_BUDGET)
    for client in clients:
        source = shaped_tasks(np.random.default_rng([seed, client.index]), 0x1000 * (client.index + 1), None,
                              (1, 65), (1, 9))
        feeder.add(client, arena_limited(client, source))
    feeder.start(interval=16)
    await ClockCycles(dut.clk, WARM_UP)
    return env, probe, slots, sharing, clients, feeder


def ratios(probe, clients, weights, start, end):
    """Issues of each client in [start, end) and its issue share over its weight share among clients."""
    issues = np.array([probe.issues[c.index].count(start, end) for c in clients])
    share = np.array([weights[c.index] for c in clients], dtype=float)
    return issues, issues / max(issues.sum(), 1) / (share / share.sum())


def slot_use(slots, start, end):
    """Mean slots held by each client in [start, end) and the most held at once."""
    held = [0.0] * km.NUM_CLIENTS
    changes = []
    for job in slots.jobs + list(slots.held.values()):
        low, high = max(job["cycle"], start), min(job.get("end", end), end)
        if low < high:
            held[job["client"]] += (high - low) / (end - start)
            changes += [(low, 1), (high, -1)]

    # an end sorts before a bind of the same cycle
    level = peak = 0
    for _, change in sorted(changes):
        level += change
        peak = max(peak, level)
    return held, peak


def listed(values, form="{}"):
    return ", ".join(form.format(value) for value in values)


async def measure_share(env, probe, slots, sharing, clients, weights, label):
    window = (cycle_now(), cycle_now() + WINDOW)
    await ClockCycles(env.dut.clk, WINDOW)
    check_share(env, probe, slots, clients, weights, window, label)
    sharing.report(clients, *window, label)
    return window


def check_share(env, probe, slots, clients, weights, window, label):
    """Issue share of every client over one window against the bound, with the load check."""
    issues, ratio = ratios(probe, clients, weights, *window)
    held, peak = slot_use(slots, *window)
    env.check(issues.sum() > 0, f"{label}: no issue in the window")
    figure(f"QR {label}, issue cycles in the window of {WINDOW} cycles",
           f"{issues.sum()}, at most {peak} slots held at once")

    low, high = SHARE_BOUNDS
    for client, count, value in zip(clients, issues, ratio):
        c = client.index
        figure(f"QR {label}, client {c} weight {weights[c]} issue share over weight share",
               f"{value:.3f} from {count} issues, {probe.starts[c].count(*window)} problems bound, "
               f"{held[c]:.1f} slots held, never fewer than {waiting(probe, client, *window)[0]} jobs waiting",
               f"{low:.2f} to {high:.2f}")
        env.check(low <= value <= high,
                  f"{label}: client {c} weight {weights[c]}: {count} of {issues.sum()} issues, ratio {value:.3f}")
    check_loaded(env, probe, clients, *window, label)


async def close(env, slots, feeder, clients, label):
    """Retire every posted job, then check records, slots, registers, irq lines and memory."""
    await feeder.drain()
    for client in clients:
        env.check(len(client.results) == feeder.posted[client.index],
                  f"{label}: client {client.index} retired {len(client.results)} of "
                  f"{feeder.posted[client.index]} jobs")
    env.check_irq(f"{label} end: ")
    await finish(env, slots, clients, label)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_qr_share_equal_weights(dut):
    weights = (1, 1, 1, 1)
    env, probe, slots, sharing, clients, feeder = await saturated(dut, SEED, weights)
    await measure_share(env, probe, slots, sharing, clients, weights, "weights 1:1:1:1")
    await close(env, slots, feeder, clients, "equal weights")


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_qr_share_weights_8421(dut):
    weights = (8, 4, 2, 1)
    env, probe, slots, sharing, clients, feeder = await saturated(dut, SEED + 1, weights)
    await measure_share(env, probe, slots, sharing, clients, weights, "weights 8:4:2:1")
    await close(env, slots, feeder, clients, "weights 8:4:2:1")


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_qr_share_three_clients(dut):
    # the idle client gets the largest weight, which must not count while it is off
    weights = (4, IDLE_WEIGHT, 2, 1)
    env, probe, slots, sharing, clients, feeder = await saturated(dut, SEED + 2, weights, idle=IDLE_CLIENT,
                                                                  ring=THREE_CLIENT_RING)
    await measure_share(env, probe, slots, sharing, clients, weights, "three clients 4:2:1")

    binds = len(probe.starts[IDLE_CLIENT].cycles)
    figure("QR three clients, problems bound for the disabled client", binds, 0)
    env.check(binds == 0, f"client {IDLE_CLIENT} was never enabled, yet {binds} problems were bound for it")
    await close(env, slots, feeder, clients, "three clients")


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_qr_share_weight_change(dut):
    env, probe, slots, sharing, clients, feeder = await saturated(dut, SEED + 3, OLD_WEIGHTS)
    low, high = STEP_BOUNDS

    # steps before the write, against the old weights, for the spread of a settled share
    start = cycle_now()
    await ClockCycles(dut.clk, STEP * STEPS_BEFORE)
    for k in range(STEPS_BEFORE):
        issues, ratio = ratios(probe, clients, OLD_WEIGHTS, start + k * STEP, start + (k + 1) * STEP)
        figure(f"QR weight change, issue share over old weight share, step {k - STEPS_BEFORE} of {STEP} cycles",
               f"{listed(ratio, '{:.3f}')} from issues {listed(issues)}")

    # new weights while every client has jobs in flight
    async with feeder.lock:
        for client in clients:
            await client.sync_head()
        in_flight = [len(client.pending) for client in clients]
        env.check(min(in_flight) > 0, f"weight change: jobs in flight {in_flight}")
        for client, weight in zip(clients, NEW_WEIGHTS):
            await set_weight(env, client.index, weight)
    written = cycle_now()
    settled_window = (written + WEIGHT_SETTLE, written + WEIGHT_SETTLE + WINDOW)
    await ClockCycles(dut.clk, STEP * STEPS_AFTER)

    inside = []
    for k in range(STEPS_AFTER):
        step = (written + k * STEP, written + (k + 1) * STEP)
        issues, ratio = ratios(probe, clients, NEW_WEIGHTS, *step)
        held, _ = slot_use(slots, *step)
        inside.append(all(low <= r <= high for r in ratio))
        figure(f"QR weight change, issue share over new weight share, cycles {k * STEP} to {(k + 1) * STEP} "
               f"after the write", f"{listed(ratio, '{:.3f}')} from issues {listed(issues)}, slots held "
               f"{listed(held, '{:.1f}')}", f"{low:.2f} to {high:.2f}")
    end = written + STEP * STEPS_AFTER
    check_loaded(env, probe, clients, written, end, "weight change")

    # the first step from which every later step stays inside the bound
    settled = next((k for k in range(STEPS_AFTER) if all(inside[k:])), None)
    name = f"QR weight change, start of the steps that all stay within {low:.2f} to {high:.2f} of the new weights"
    if settled is None:
        figure(name, f"none by the last step, {STEP * STEPS_AFTER} cycles after the write", f"<= {SETTLE_LIMIT} cycles")
    else:
        figure(name, f"step {settled}, {settled * STEP} cycles after the write", f"<= {SETTLE_LIMIT} cycles")
    env.check(settled is not None and settled * STEP <= SETTLE_LIMIT,
              f"weight change: share inside {low:.2f} to {high:.2f} of the new weights in steps {inside}")

    # the last 20,000 cycles as one window, to tell a slow change from a wrong share
    issues, ratio = ratios(probe, clients, NEW_WEIGHTS, end - WINDOW, end)
    figure(f"QR weight change, issue share over new weight share, cycles {end - written - WINDOW} to "
           f"{end - written} after the write", f"{listed(ratio, '{:.3f}')} from issues {listed(issues)}")

    # the share one settling time after the write, against the bound of a settled share
    await ClockCycles(dut.clk, settled_window[1] - cycle_now())
    check_share(env, probe, slots, clients, NEW_WEIGHTS, settled_window,
                f"weight change, {WEIGHT_SETTLE} to {WEIGHT_SETTLE + WINDOW} cycles after the write")
    sharing.report(clients, start, settled_window[1], "weight change, from the warm-up to the end of the window")
    await close(env, slots, feeder, clients, "weight change")
