from collections import deque
from contextlib import nullcontext

import numpy as np
from cocotb.triggers import ClockCycles

import kc_model as km
from kc_env import BEAT, cycle_now

SLVERR = 2
DECERR = 3
RESPONSE_NAMES = {SLVERR: "slverr", DECERR: "decerr"}
HALTED = 4


class Plan:
    def __init__(self, flavor, response=None):
        self.flavor = flavor
        self.response = response


def plan_jobs(rng, clients, jobs_per_client, random_flavors, required_flavors, error_flavors, insert=False):
    """Job plans per client, with every required flavor placed on a random client.

    Without insert a required flavor takes the place of a drawn one, so two of them can meet.
    """
    names = [name for name, _ in random_flavors]
    weights = np.array([w for _, w in random_flavors], dtype=float)
    plans = []
    for _ in range(clients):
        picks = rng.choice(len(names), jobs_per_client, p=weights / weights.sum())
        plans.append([Plan(names[i], None) for i in picks])
    for flavor, response in required_flavors:
        stream = plans[int(rng.integers(0, clients))]
        if insert:
            stream.insert(int(rng.integers(0, len(stream) + 1)), Plan(flavor, response))
        else:
            stream[int(rng.integers(0, len(stream)))] = Plan(flavor, response)
    for stream in plans:
        for plan in stream:
            if plan.response is None and plan.flavor in error_flavors:
                plan.response = SLVERR if rng.integers(0, 2) else DECERR
    return plans


def plan_episodes(rng, clients, jobs, required, kinds):
    episodes = [[] for _ in clients]
    count = max(2, jobs // 8)
    for stream in episodes:
        for _ in range(count):
            stream.append((kinds[int(rng.integers(0, len(kinds)))], None))
    for kind, argument in required:
        stream = episodes[int(rng.integers(0, len(episodes)))]
        stream.insert(int(rng.integers(0, len(stream) + 1)), (kind, argument))
    return episodes


def weight_lock(env):
    """The environment's lock of WEIGHT writes against register checks, where it has one."""
    lock = getattr(env, "weight_lock", None)
    return nullcontext() if lock is None else lock


async def reweigh(env, rng, soak_clients):
    """Weight writes at random times, some of them refused."""
    while not all(s.done for s in soak_clients):
        await ClockCycles(env.dut.clk, int(rng.integers(100, 800)))
        c = int(rng.integers(0, km.NUM_CLIENTS))
        choice = int(rng.integers(0, 8))
        async with weight_lock(env):
            if choice == 0:
                await env.client_write(c, km.WEIGHT, int(rng.integers(1, 16)))
            elif choice == 1:
                await env.client_write(c, km.WEIGHT, 0 if rng.integers(0, 2) else 16, privileged=True)
            else:
                await env.client_write(c, km.WEIGHT, int(rng.integers(1, 16)), privileged=True)
                env.count("weight_change")


async def retire_all(env, clients):
    for client in clients:
        await client.sync_head()
        env.check(not client.pending, f"client {client.index}: {len(client.pending)} records missing")
    await ClockCycles(env.dut.clk, 2)


def missing_stimulus(env, required):
    missing = [name for name in required if not env.tally.get(name)]
    if not env.coverage.get("phase_0"):
        missing.append("ring wrap")
    return missing


def check_rules(env, soak_clients):
    """Every injected data error of a job that ran was answered exactly once."""
    for soak in soak_clients:
        for job, _ in soak.results():
            for rule in job.soak_rules:
                env.check(len(rule["hits"]) == 1,
                          f"client {soak.index} tag 0x{job.desc.user_tag:04x}: {job.soak_flavor} error "
                          f"at 0x{rule['start']:08x} answered {len(rule['hits'])} times")


class SoakEpisodes:
    """Episodes of one client's soak.

    The block's own class sets client and gives post, take_plans, post_batch,
    make_room, check_untouched and before_enable.
    """

    def __init__(self, env, index, rng, plans, stall):
        self.env = env
        self.index = index
        self.rng = rng
        self.plans = deque(plans)
        self.stall = stall
        self.client = None
        self.tag = 0
        self.posted = 0
        self.retired = 0
        self.discarded = 0
        self.done = False

    def next_tag(self):
        self.tag += 1
        return (self.index << 12) | (self.tag & 0xFFF)

    def results(self):
        return self.client.results

    def batch_size(self):
        room = self.client.free_entries()
        return min(room, int(self.rng.integers(1, 13)))

    async def collect(self, keep=0):
        before = len(self.client.results)
        ok = await self.client.collect(self.stall, keep)
        self.retired += len(self.client.results) - before
        return ok

    async def drain(self, label):
        env = self.env
        if await env.wait_drained(self.index, budget=3 * self.stall):
            env.model.became_drained(self.index)
        before = len(self.client.results)
        head = await self.client.sync_head()
        self.retired += len(self.client.results) - before
        self.check_untouched(label)
        return head

    async def recover(self, label):
        env = self.env
        c = self.index
        async with weight_lock(env):
            for offset in km.CLIENT_REGISTERS.values():
                await env.read_reg(km.client_address(c, offset), label=f"client {c} {label}: ")
        await env.client_write(c, km.IRQ_STATUS, km.IRQ_DONE | km.IRQ_ERROR | km.IRQ_DRAINED)
        await self.before_enable()
        await self.client.enable()
        for offset in (km.STATUS, km.FAIL_INDEX, km.HEAD):
            await env.read_reg(km.client_address(c, offset), label=f"client {c} enabled after {label}: ")

    async def wait_halted(self):
        env = self.env
        start = cycle_now()
        while True:
            status = await env.client_read(self.index, km.STATUS, check=False)
            if status & HALTED or cycle_now() - start > self.stall:
                return status
            await ClockCycles(env.dut.clk, 8)

    async def plain(self, _):
        await self.post_batch()
        pending = len(self.client.pending)
        return await self.collect(keep=int(self.rng.integers(0, pending // 2 + 1)))

    async def disable(self, _):
        env = self.env
        await self.post_batch(count=max(self.batch_size(), min(6, self.client.free_entries())))
        await ClockCycles(env.dut.clk, int(self.rng.integers(0, 800)))
        await env.client_write(self.index, km.CTRL, 0)
        env.count("disable")
        head = await self.drain("disable")
        await ClockCycles(env.dut.clk, 100)
        again = await self.client.sync_head()
        env.check(again == head, f"client {self.index}: HEAD moved from {head} to {again} while drained")
        await self.recover("drained")
        return await self.collect(keep=int(self.rng.integers(0, 3)))

    async def halt_batch(self, response):
        """The response, the plans of a batch and the position of the job that meets the error."""
        response = response or (SLVERR if self.rng.integers(0, 2) else DECERR)
        await self.make_room(2)
        plans = self.take_plans(max(2, self.batch_size()))
        victim = int(self.rng.integers(0, len(plans))) if plans else None
        return response, plans, victim

    async def desc_halt(self, response):
        env = self.env
        client = self.client
        response, plans, victim = await self.halt_batch(response)
        if not plans:
            return True
        for position, plan in enumerate(plans):
            if position == victim:
                entry = client.ring.entry_address(client.ring.fetch)
                rule = env.memory.fail_reads(entry, entry + BEAT, response, bool(self.rng.integers(0, 2)), count=1)
            self.post(plan)
        await client.ring_doorbell()
        status = await self.wait_halted()
        if not rule["hits"]:
            env.error(f"client {self.index}: descriptor read error at entry 0x{entry:08x} never injected")
            rule["count"] = 0
            return False
        failed = rule["hits"][0]
        fail_index = (failed - client.ring.base) // BEAT
        env.count(f"desc_halt_{RESPONSE_NAMES[response]}")
        env.model.halt(self.index, km.HALT_DESC_READ, fail_index)
        env.check(status & HALTED, f"client {self.index}: not halted by the descriptor read error")
        await self.drain("descriptor halt")
        pending = [address for _, address, _, _ in client.pending]
        env.check(failed in pending and entry in pending,
                  f"client {self.index}: HEAD {client.head} passed the failed descriptor read at "
                  f"entry {fail_index}")
        await self.recover("descriptor halt")
        return await self.collect(keep=int(self.rng.integers(0, 3)))

    async def record_halt(self, response):
        env = self.env
        client = self.client
        response, plans, victim = await self.halt_batch(response)
        if not plans:
            return True
        rules = []
        for position, plan in enumerate(plans):
            if position == victim:
                entry = client.ring.entry_address(client.ring.fetch)
                fail_index = client.ring.fetch
                rules.append(env.memory.fail_writes(entry, entry + BEAT, response, awid=1 + self.index, count=1))
            elif position > victim and self.rng.integers(0, 3) == 0:
                # a later record error keeps the first cause and index
                later = client.ring.entry_address(client.ring.fetch)
                rules.append(env.memory.fail_writes(later, later + BEAT, DECERR + SLVERR - response,
                                                    awid=1 + self.index, count=1))
            self.post(plan)
        await client.ring_doorbell()
        status = await self.wait_halted()
        env.count(f"record_halt_{RESPONSE_NAMES[response]}")
        env.model.halt(self.index, km.HALT_RECORD_WRITE, fail_index)
        env.check(status & HALTED, f"client {self.index}: not halted by the record write error")
        await self.drain("record halt")
        env.check(len(rules[0]["hits"]) == 1, f"client {self.index}: record error at entry {fail_index} "
                  f"injected {len(rules[0]['hits'])} times")
        env.check(entry not in [address for _, address, _, _ in client.pending],
                  f"client {self.index}: HEAD {client.head} stopped before the failed record {fail_index}")
        for rule in rules[1:]:
            env.count("record_error_while_halted", len(rule["hits"]))
            rule["count"] = 0
        await self.recover("record halt")
        return await self.collect(keep=int(self.rng.integers(0, 3)))
