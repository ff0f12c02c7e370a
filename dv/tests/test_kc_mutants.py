import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import kc_model as km
import kc_stimulus as st
from kc_env import MEM_BASE, Client, Env, cycle_now, value_of
from kc_measure import (CLIENT_MASK, SLOT_MASK, SLOT_START_CLIENT, SLOT_START_SLOT, Feeder, Handles, bit,
                        compact_pool, set_weight, spd_source, steady_memory)

ISSUE_AGE_LIMIT = 16
NUM_SLOTS = 16

WEIGHTS = (15, 1, 6, 3)
JOBS_PER_CLIENT = 31


async def start(dut, seed):
    env = Env(dut, seed)
    await env.reset()
    return env


async def backlogged_clients(env, weights, jobs, order):
    clients = []
    owner = {}
    for index, weight in enumerate(weights):
        base, limit = st.window(index)
        client = Client(env, index, base, 32, win_base=base, win_limit=limit)
        await client.configure()
        await env.client_write(index, km.WEIGHT, weight, privileged=True)
        allocator = st.window_allocator(index)
        for tag in range(jobs):
            a = st.good_spd(env.rng, order, 0)
            desc = st.place(env, allocator, a, 0, 0xA000 + (index << 8) + tag)
            client.post(desc)
            owner[desc.a_addr] = index
        clients.append(client)
    return clients, owner


class IssueWatch:
    """Waiting time of every issue candidate of the sequencer's arbiter."""

    def __init__(self, env):
        self.env = env
        self.arb = env.dut.u_kc_chol.u_seq.u_arb
        self.since = [None] * NUM_SLOTS
        self.longest = 0
        self.aged = 0
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        cycle = 0
        while self.running:
            await RisingEdge(self.env.dut.clk)
            cycle += 1
            if value_of(self.env.dut.rst_ni) != 1:
                self.since = [None] * NUM_SLOTS
                continue
            cand = value_of(self.arb.cand_i) or 0
            granted = value_of(self.arb.grant_slot_o) if value_of(self.arb.grant_valid_o) else None
            waiting = [s for s in range(NUM_SLOTS) if cand >> s & 1 and self.since[s] is not None]

            # oldest first once a slot has waited past the age limit
            if waiting:
                first = min(self.since[s] for s in waiting)
                if cycle - first > ISSUE_AGE_LIMIT:
                    self.aged += 1
                    oldest = [s for s in waiting if self.since[s] == first]
                    self.env.check(granted in oldest,
                                   f"slot {granted} issued while slots {oldest} waited {cycle - first} cycles")

            for slot in range(NUM_SLOTS):
                if not cand >> slot & 1 or slot == granted:
                    if self.since[slot] is not None:
                        self.longest = max(self.longest, cycle - self.since[slot])
                    self.since[slot] = None
                elif self.since[slot] is None:
                    self.since[slot] = cycle


async def collect_all(clients):
    progress = True
    while progress and any(c.pending for c in clients):
        progress = False
        for client in clients:
            if client.pending:
                progress |= await client.collect(3000, keep=max(len(client.pending) - 2, 0))
    return all(not c.pending for c in clients)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_weighted_clients(dut):
    env = await start(dut, 71)
    clients, owner = await backlogged_clients(env, WEIGHTS, JOBS_PER_CLIENT, 16)

    # every client rings at once so all four are backlogged
    env.monitor.trace = []
    watch = IssueWatch(env)
    for client in clients:
        await client.ring_doorbell()
    await collect_all(clients)
    watch.running = False

    # an aged slot is issued within one pass over the slots
    env.log.info(f"longest issue wait {watch.longest} cycles, {watch.aged} cycles with an aged slot")
    env.check(watch.longest <= ISSUE_AGE_LIMIT + NUM_SLOTS,
              f"an issue candidate waited {watch.longest} cycles")

    # dispatch order from the first read of each matrix
    dispatched = [owner[event[3]] for event in env.monitor.trace
                  if event[1] == "ar" and event[3] in owner]
    env.check(len(dispatched) == len(owner),
              f"{len(dispatched)} matrix loads seen for {len(owner)} jobs")

    # while every client still has work, the weights set the shares
    window = []
    left = [JOBS_PER_CLIENT] * len(WEIGHTS)
    for client in dispatched:
        if min(left) == 0:
            break
        window.append(client)
        left[client] -= 1
    total = sum(WEIGHTS)
    for index, weight in enumerate(WEIGHTS):
        share = window.count(index) / max(len(window), 1)
        expected = weight / total
        env.log.info(f"client {index} weight {weight}: {share:.2f} of {len(window)} dispatches")
        env.check(expected / 2 <= share <= 2 * expected + 2 * km.NUM_CLIENTS / max(len(window), 1),
                  f"client {index} weight {weight}: share {share:.2f}, expected about {expected:.2f}")

    for client in clients:
        await client.sync_head()
    env.check_memory("weighted clients")
    env.finish()


DEBT_SEED = 83
LIGHT_WEIGHT = 1
HEAVY_WEIGHT = 15
HEAVY_RING_SIZE = 32
LIGHT_RING_SIZE = 16
DEBT_RUN = 7000
GUARANTEED_SLOTS = 2


class SlotWatch:
    """Slots held by one client, from its slot start to the slot's release."""

    def __init__(self, env, client):
        self.env = env
        self.client = client
        self.core = env.dut.u_kc_chol
        self.owner = {}
        self.held = 0
        self.steps = [(0, 0)]
        self.starts = []
        cocotb.start_soon(self._run())

    async def _run(self):
        core = Handles(self.core, "slot_start_valid", "slot_start_ready", "slot_start",
                       "slot_done_valid", "slot_done")
        slot_shift = len(core.slot_done) - 4
        edge = RisingEdge(self.env.dut.clk)
        while True:
            await edge
            if value_of(self.env.dut.rst_ni) != 1:
                continue
            now = cycle_now()

            # a release before a start in the same cycle
            if bit(core.slot_done_valid):
                slot = (value_of(core.slot_done) or 0) >> slot_shift & SLOT_MASK
                if self.owner.pop(slot, None) == self.client:
                    self.held -= 1
            if bit(core.slot_start_valid) and bit(core.slot_start_ready):
                packed = value_of(core.slot_start) or 0
                client = packed >> SLOT_START_CLIENT & CLIENT_MASK
                self.owner[packed >> SLOT_START_SLOT & SLOT_MASK] = client
                if client == self.client:
                    self.held += 1
                    self.starts.append(now)
            if self.held != self.steps[-1][1]:
                self.steps.append((now, self.held))

    def peak(self, start, end):
        level = 0
        peak = 0
        for cycle, value in self.steps:
            if cycle >= end:
                break
            if cycle < start:
                level = value
                continue
            peak = max(peak, value)
        return max(peak, level)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_light_client_debt(dut):
    env = await start(dut, DEBT_SEED)
    steady_memory(env)
    pool = compact_pool()
    feeder = Feeder(env, pool)
    weights = (HEAVY_WEIGHT, LIGHT_WEIGHT, HEAVY_WEIGHT, HEAVY_WEIGHT)
    light = weights.index(LIGHT_WEIGHT)

    for index, weight in enumerate(weights):
        size = LIGHT_RING_SIZE if index == light else HEAVY_RING_SIZE
        client = Client(env, index, MEM_BASE + 32 * HEAVY_RING_SIZE * index, size)
        await set_weight(env, index, weight)
        await client.configure()
        rng = np.random.default_rng([DEBT_SEED, index])
        feeder.add(client, spd_source(env, pool, rng, lambda: 16, 0x2000 * (index + 1)))
    watch = SlotWatch(env, light)
    begin = cycle_now()
    feeder.start(interval=32)
    await ClockCycles(dut.clk, DEBT_RUN)
    end = cycle_now()
    await feeder.drain()

    # The light client is charged 15 for every order-16 job it gets under the
    # guarantee and refilled only 16 per round, so it is in debt from its first
    # two dispatches on and its debt passes -256 after about 5000 cycles. In
    # debt it is dispatched only while its slots and landing frames number fewer
    # than two, so it can never hold more than two slots.
    peak = watch.peak(begin, end)
    env.log.info(f"light client: {len(watch.starts)} slot starts in {end - begin} cycles, at most {peak} slots held")
    env.check(peak <= GUARANTEED_SLOTS,
              f"weight {LIGHT_WEIGHT} client held {peak} slots, more than the {GUARANTEED_SLOTS} guaranteed")

    env.check_memory("light client debt")
    env.finish()
