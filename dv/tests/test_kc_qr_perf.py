import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from kc_env import BEAT, MEM_BASE, MEM_SIZE, cycle_now, value_of
from kc_measure import (CLIENT_MASK, SLOT_MASK, Feeder, Probe, QrShareProbe, bit, check_loaded, figure, qr_points,
                        set_weight, steady_memory, waiting)
from kc_qr_env import STALL_BUDGET, QrClient, Task, conclude, random_problem, start_env

ROWS, COLS = 32, 8

BATCH = 64
BATCH_RING = 128
BATCH_TARGET = 24000
SPARE_RING = 16

LOAD_RING, IDLE_RING = 16, 4
PHASES, PHASE_STEP = 12, 89
LATENCY_BOUND = 1.5
LATENCY_WEIGHTS = (8, 4, 2, 1)
WARM_UP = 4000

WEIGHTS = (4, 2, 1, 1)
# rings of 24 entries left the weight-4 client without a waiting job on some seeds
SHARE_RING = 32
WINDOW = 20000
SHARE_BOUNDS = (0.95, 1.05)
SHARE_SEED = int(os.environ.get("QR_SHARE_SEED", "1301"))


async def probed_env(dut, seed):
    env = await start_env(dut, seed)
    steady_memory(env)
    return env, Probe(env, units=False, points=qr_points(dut.u_kc_qr))


async def enable(env, clients):
    for client in clients:
        await client.configure()
    env.restrict_traffic()


def shaped_tasks(rng, tag, opcode=1, rows=ROWS, cols=COLS):
    """Endless source of problems of one shape, or of random shapes when rows and cols are ranges."""
    count = [0]

    def make():
        m = rows if isinstance(rows, int) else int(rng.integers(*rows))
        n = cols if isinstance(cols, int) else int(rng.integers(*cols))
        a, b = random_problem(rng, m, n)
        task = Task(a, b, opcode if opcode is not None else int(rng.integers(0, 2)), (tag + count[0]) & 0xFFFF)
        count[0] += 1
        make.shapes.append((m, n))
        return task

    make.shapes = []
    return make


class SlotSpans:
    """Each bound job as [client, bind cycle, cycle of its last issue so far], from the probe points."""

    def __init__(self, dut):
        self.spans = []
        self.by_slot = {}
        cocotb.start_soon(self._run(dut))

    async def _run(self, dut):
        points = qr_points(dut.u_kc_qr)
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            now = cycle_now()
            if bit(points.issue_valid):
                span = self.by_slot.get((value_of(points.issue) or 0) >> points.issue_slot & SLOT_MASK)
                if span is not None:
                    span[2] = now
            if bit(points.start_valid):
                packed = value_of(points.start) or 0
                span = [packed >> points.start_client & CLIENT_MASK, now, now]
                self.by_slot[packed >> points.start_slot & SLOT_MASK] = span
                self.spans.append(span)

    def busy(self, client, window):
        """Mean slots holding a job of the client between its bind and its last issue."""
        start, end = window
        cycles = sum(max(0, min(last + 1, end) - max(bound, start)) for owner, bound, last in self.spans
                     if owner == client)
        return cycles / (end - start)


def issue_rate(probe, start, end):
    return f"{100 * probe.count('issue', start, end) / max(end - start, 1):.1f} % of cycles"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_qr_batch_throughput(dut):
    env, probe = await probed_env(dut, 1101)
    rng = env.rng

    # client 0 submits, the other three sit enabled on small windows at the top
    spare = BEAT * SPARE_RING
    top = MEM_BASE + MEM_SIZE
    submitter = QrClient(env, 0, BATCH_RING, window=(MEM_BASE, top - 3 * spare))
    submitter.arena_start = submitter.next_free = MEM_BASE + BEAT * BATCH_RING
    idle = [QrClient(env, c, SPARE_RING, window=(top - (4 - c) * spare, top - (3 - c) * spare)) for c in (1, 2, 3)]
    await enable(env, [submitter] + idle)

    # whole batch behind one doorbell
    source = shaped_tasks(rng, 0xB000)
    for _ in range(BATCH):
        submitter.post(source())
    await submitter.ring_doorbell()
    await ClockCycles(dut.clk, 1)
    start = probe.last_tail_write(0)
    await submitter.collect(STALL_BUDGET)
    env.check(len(submitter.results) == BATCH, f"{len(submitter.results)} of {BATCH} records retired")

    last = probe.record_cycle(0, submitter.ring.entry_address(BATCH - 1), start or 0)
    env.check(start is not None and last is not None, "doorbell or last record not seen on the bus")
    if start is not None and last is not None:
        cycles = last - start
        figure(f"QR batch of {BATCH} problems of {ROWS} x {COLS}, doorbell to last record", cycles,
               f"<= {BATCH_TARGET}", "cycles")
        binds = probe.starts[0].cycles
        issues = probe.series["issue"].cycles
        figure("QR batch issue rate", issue_rate(probe, start, last + 1))
        figure("QR batch issues per problem", f"{probe.count('issue', start, last + 1) / BATCH:.1f}")
        figure("QR batch W channel utilisation", f"{100 * probe.utilisation('w', start, last + 1):.1f} %")
        env.log.info(f"batch timeline from the doorbell: first bind {binds[0] - start}, last bind "
                     f"{binds[-1] - start}, last issue {issues[-1] - start}, last record {cycles}")
        env.check(cycles <= BATCH_TARGET, f"{BATCH} problems of {ROWS} x {COLS} took {cycles} cycles, "
                  f"target {BATCH_TARGET}")
    conclude(env, "batch")


async def timed_job(env, probe, client, task):
    """Cycles from the TAIL write to the record's data beat, with the record retired and checked."""
    client.post(task)
    record_address = client.pending[-1][1]
    await client.ring_doorbell()
    await ClockCycles(env.dut.clk, 1)
    rung = probe.last_tail_write(client.index)
    if rung is None:
        env.error(f"tag 0x{task.tag:04x}: doorbell not seen")
        return None

    # records are polled, so the bus cycle is looked up once HEAD has passed
    if not await client.collect(STALL_BUDGET):
        return None
    written = probe.record_cycle(client.index, record_address, rung)
    env.check(written is not None, f"tag 0x{task.tag:04x}: record beat not seen")
    return None if written is None else written - rung


async def idle_client_latency(dut, weights=None):
    env, probe = await probed_env(dut, 1201)
    rng = env.rng
    loaded = [QrClient(env, c, LOAD_RING) for c in range(3)]
    idle = QrClient(env, 3, IDLE_RING)
    if weights is not None:
        for c, weight in enumerate(weights):
            await set_weight(env, c, weight)
    await enable(env, loaded + [idle])
    a, b = random_problem(rng, ROWS, COLS)
    tags = iter(range(0xE000, 0xF000))
    label = "" if weights is None else f", weights {':'.join(str(w) for w in weights)}"

    # same problem on an empty engine
    reference = await timed_job(env, probe, idle, Task(a, b, 1, next(tags)))
    env.check(reference is not None, "idle-engine latency not measured")
    reference = reference or 1
    figure(f"QR idle-engine latency of a {ROWS} x {COLS} problem{label}", reference, unit="cycles")
    limit = LATENCY_BOUND * reference

    # three saturating clients
    feeder = Feeder(env, None, budget=STALL_BUDGET)
    for client in loaded:
        feeder.add(client, shaped_tasks(np.random.default_rng([1201, client.index]), 0x1000 * (client.index + 1)))
    feeder.start()
    await ClockCycles(dut.clk, WARM_UP)

    # phases after a record of client 0
    latencies = []
    first = cycle_now()
    for phase in range(PHASES):
        seen = probe.record_counts[0]
        while probe.record_counts[0] == seen:
            await ClockCycles(dut.clk, 1)
        await ClockCycles(dut.clk, 1 + phase * PHASE_STEP)
        latency = await timed_job(env, probe, idle, Task(a, b, 1, next(tags)))
        if latency is not None:
            latencies.append(latency)
            env.log.info(f"phase {phase} (offset {phase * PHASE_STEP}): {latency} cycles")
    last = cycle_now()
    await feeder.drain()

    lowest = min(feeder.lowest_level(c.index, first, last) for c in loaded)
    figure(f"QR loaded issue rate during the phases{label}", issue_rate(probe, first, last))
    figure(f"QR lowest loaded ring level during the phases{label}", f"{lowest} entries", "at least 1")
    env.check(lowest > 0, f"a loaded ring ran empty during the phases, lowest level {lowest}")
    worst = max(latencies, default=0)
    figure(f"QR worst latency of the idle client's {ROWS} x {COLS} problem under three saturating clients{label}",
           f"{worst} cycles, {worst / reference:.2f} x idle over {len(latencies)} phases", f"<= {limit:.0f} cycles")
    env.check(len(latencies) == PHASES, f"{len(latencies)} of {PHASES} phases measured")
    env.check(worst <= limit, f"worst loaded latency {worst} cycles, limit {limit:.0f}")
    conclude(env, "latency")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_qr_idle_client_latency(dut):
    await idle_client_latency(dut)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_qr_idle_client_latency_weighted(dut):
    # the idle client at the lowest weight, beside 8:4:2 on the saturating clients
    await idle_client_latency(dut, LATENCY_WEIGHTS)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_qr_weighted_issue_share(dut):
    env, probe = await probed_env(dut, SHARE_SEED)
    spans = SlotSpans(dut)
    sharing = QrShareProbe(env)
    clients = [QrClient(env, c, SHARE_RING) for c in range(len(WEIGHTS))]
    for client, weight in zip(clients, WEIGHTS):
        await set_weight(env, client.index, weight)
    await enable(env, clients)

    # mixed shapes and opcodes down to 1 x 1
    feeder = Feeder(env, None, budget=STALL_BUDGET)
    sources = [shaped_tasks(np.random.default_rng([SHARE_SEED, c.index]), 0x1000 * (c.index + 1), None, (1, 65), (1, 9))
               for c in clients]
    for client, source in zip(clients, sources):
        feeder.add(client, source)
    feeder.start(interval=16)

    await ClockCycles(dut.clk, WARM_UP)
    window = (cycle_now(), cycle_now() + WINDOW)
    await ClockCycles(dut.clk, WINDOW)
    await feeder.drain()

    # issue share over weight share
    issues = np.array([probe.issues[c].count(*window) for c in range(len(WEIGHTS))])
    ratios = issues / max(issues.sum(), 1) / (np.array(WEIGHTS) / sum(WEIGHTS))
    env.check(issues.sum() > 0, "no issue in the window")
    figure(f"QR fairness seed {SHARE_SEED}, issue cycles in the window of {WINDOW} cycles", issues.sum())

    # the most issues the jobs bound in the window can take, taking a client's binds to follow its ring order
    charged = np.array([sum((m + 3) * (n + 1) for cycle, (m, n) in zip(probe.starts[c].cycles, source.shapes)
                            if window[0] <= cycle < window[1]) for c, source in enumerate(sources)])
    charge_ratios = charged / max(charged.sum(), 1) / (np.array(WEIGHTS) / sum(WEIGHTS))
    low, high = SHARE_BOUNDS
    for c, (weight, count, ratio) in enumerate(zip(WEIGHTS, issues, ratios)):
        figure(f"QR fairness seed {SHARE_SEED}, client {c} weight {weight} issue share over weight share",
               f"{ratio:.3f} from {count} issues, {probe.starts[c].count(*window)} problems bound, charge ratio "
               f"{charge_ratios[c]:.3f}, {spans.busy(c, window):.1f} slots busy, never fewer than "
               f"{waiting(probe, clients[c], *window)[0]} jobs waiting", f"{low:.2f} to {high:.2f}")
        env.check(low <= ratio <= high,
                  f"client {c} weight {weight}: {count} of {issues.sum()} issues, ratio {ratio:.3f}")
    sharing.report(clients, *window, f"fairness seed {SHARE_SEED}")
    check_loaded(env, probe, clients, *window, "fairness")
    conclude(env, "fairness")
