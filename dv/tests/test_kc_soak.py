import os

import cocotb
from cocotb.triggers import ClockCycles, SimTimeoutError, with_timeout

import kc_model as km
import kc_soak_stimulus as ss
import kc_stimulus as st
from kc_soak import SoakEpisodes, check_rules, missing_stimulus, plan_episodes, retire_all, reweigh
from kc_env import BEAT, CLOCK_NS, MEM_BASE, RING_AREA, Client, Env, cycle_now, pause_pattern

SEED = int(os.environ.get("KC_SOAK_SEED", "1"))
JOBS = int(os.environ.get("KC_SOAK_JOBS", "20"))
WATCHDOG = int(os.environ.get("KC_SOAK_CYCLES", str(40000 + 2500 * JOBS)))
CLIENTS = range(km.NUM_CLIENTS)
GLOBAL_REGISTERS = [km.REG_ID, km.REG_INSTANCE, km.REG_CONFIG, km.REG_IRQ_SUMMARY]
STALL = 8000
RING_SIZES = (5, 8, 12, 16, 24, 32)
EPSILONS = [256 * v for v in range(0, 17)]

# episodes that every seed runs at least once, each on a random client
REQUIRED_EPISODES = [
    ("desc_halt", ss.SLVERR), ("desc_halt", ss.DECERR),
    ("record_halt", ss.SLVERR), ("record_halt", ss.DECERR),
    ("disable", None), ("disable", None), ("epsilon", None), ("epsilon", None),
]
RANDOM_EPISODES = ["plain"] * 6 + ["disable"] * 2 + ["epsilon"] * 2 + ["desc_halt", "record_halt"]


class SoakEnv(Env):
    """Env with a scoreboard of the live ring entries and job ranges of every client."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.live_entries = {c: {} for c in CLIENTS}
        self.live_jobs = []
        self.tally = {}

    def count(self, name, amount=1):
        self.tally[name] = self.tally.get(name, 0) + amount

    def owner_of(self, start, end, kind):
        for job in self.live_jobs:
            for low, high in job.soak_spans[kind]:
                if low <= start and end <= high:
                    return job
        return None

    def on_read_address(self, arid, address, length):
        super().on_read_address(arid, address, length)
        end = address + BEAT * (length + 1)
        for c in CLIENTS:
            ring = self.record_ranges.get(c)
            if ring is None or not ring[0] <= address < ring[1]:
                continue
            for entry in range(address, min(end, ring[1]), BEAT):
                if entry not in self.live_entries[c]:
                    self.error(f"client {c}: descriptor read 0x{address:08x} len {length} covers entry "
                               f"{(entry - ring[0]) // BEAT}, which holds no posted descriptor")
                    return
            return
        job = self.owner_of(address, end, "read")
        if job is None:
            self.error(f"read 0x{address:08x} len {length} outside every live ring entry and job range")
            return
        win_base, win_limit = self.windows.get(job.soak_client, (0, 0))
        if not km.inside(address, end, win_base, win_limit):
            self.error(f"read 0x{address:08x} for client {job.soak_client} outside its window")

    def on_write_address(self, awid, address):
        super().on_write_address(awid, address)
        client = awid - 1 if 1 <= awid <= km.NUM_CLIENTS else None
        if client is None:
            job = self.owner_of(address, address + 1, "write")
            if job is None:
                self.error(f"data write 0x{address:08x} outside every live L and B range")
            elif not km.inside(address, address + 1, *self.windows.get(job.soak_client, (0, 0))):
                self.error(f"data write 0x{address:08x} for client {job.soak_client} outside its window")
            return
        job = self.live_entries[client].pop(address, None)
        if job is None:
            self.error(f"client {client}: record write 0x{address:08x} to an entry with no live descriptor")
            return
        if job in self.live_jobs:
            self.live_jobs.remove(job)
            missing = sorted(set(job.soak_beats) - job.soak_seen)
            if missing:
                self.error(f"client {client} tag 0x{job.desc.user_tag:04x}: record issued with beats "
                           f"{[hex(b) for b in missing[:4]]} never written")

    def on_write_data(self, awid, address, strobe, data):
        super().on_write_data(awid, address, strobe, data)
        if awid != 0:
            return
        job = self.owner_of(address, address + 1, "write")
        if job is None:
            return
        label = f"client {job.soak_client} tag 0x{job.desc.user_tag:04x} beat 0x{address:08x}"
        if address in job.soak_seen:
            self.error(f"{label}: written twice")
        job.soak_seen.add(address)
        mask, expected = job.soak_beats.get(address, (0, bytes(BEAT)))
        if strobe != mask:
            self.error(f"{label}: strobe 0x{strobe:08x}, expected 0x{mask:08x}")
            return
        for byte in range(BEAT):
            if mask >> byte & 1 and data[byte] != expected[byte]:
                self.error(f"{label}: byte {byte} is 0x{data[byte]:02x}, expected 0x{expected[byte]:02x}")
                return


class SoakClient(SoakEpisodes):
    def __init__(self, env, index, rng, plans, episodes, size, epsilon):
        super().__init__(env, index, rng, plans, STALL)
        self.episodes = episodes
        base, limit = ss.window_of(index)
        self.client = Client(env, index, base, size, win_base=base, win_limit=limit, epsilon=epsilon)
        self.allocator = ss.allocator_of(index)
        self.slot_jobs = {}

    # job construction

    def build(self, plan):
        """Descriptor, post flags, matrix and error rules of one plan."""
        env = self.env
        rng = self.rng
        c = self.index
        tag = self.next_tag()
        if plan.flavor == ss.BAD_DESC:
            return ss.bad_descriptor(rng, c, tag), {}, None, [], km.BAD_DESC
        if plan.flavor == ss.WINDOW_ERR:
            return ss.window_descriptor(rng, c, tag), {}, None, [], km.WINDOW_ERR

        n = int(rng.integers(1, 17))
        if plan.flavor == ss.FAIL_LAST:
            n = int(rng.integers(2, 17))
        frac = ss.even_frac(rng)
        eps = self.client.epsilon
        a = ss.matrix_for(rng, plan.flavor, n, frac, eps)
        slot = self.allocator.take()
        previous = self.slot_jobs.get(slot.a_addr)
        if previous is not None and previous in env.live_jobs:
            raise RuntimeError(f"client {c}: slot 0x{slot.a_addr:08x} reused while its job is live")
        env.write_memory(slot.a_addr, km.pack_a(a, n))
        desc = km.Descriptor(order=n, afrac=frac, user_tag=tag, a_addr=slot.a_addr, l_addr=slot.l_addr)
        solve = plan.flavor in (ss.SOLVE, ss.READ_B) or (
            plan.flavor not in (ss.FACTOR,) and rng.integers(0, 3) == 0)
        if solve:
            desc.opcode = 1
            desc.nrhs = int(rng.integers(1, 5))
            desc.bfrac = int(rng.integers(0, 16))
            desc.b_addr = slot.a_addr + ss.B_OFFSET + BEAT * int(rng.integers(0, 5 - desc.nrhs))
            for k, b in enumerate(ss.right_hand_sides(rng, n, desc.nrhs)):
                env.write_memory(desc.b_addr + BEAT * k, km.pack_b(b))
        elif rng.integers(0, 4) == 0:
            for name, value in st.random_fields(rng).items():
                setattr(desc, name, value)

        flags = {}
        rules = []
        memory = env.memory
        if plan.flavor == ss.READ_A:
            beats = km.round_up(km.a_bytes(n), BEAT) // BEAT
            low = desc.a_addr + BEAT * int(rng.integers(0, beats))
            rules.append(memory.fail_reads(low, low + BEAT, plan.response, bool(rng.integers(0, 2)), count=1))
            flags["read_error"] = True
        elif plan.flavor == ss.READ_B:
            low = desc.b_addr + BEAT * int(rng.integers(0, desc.nrhs))
            rules.append(memory.fail_reads(low, low + BEAT, plan.response, bool(rng.integers(0, 2)), count=1))
            flags["read_error"] = True
        elif plan.flavor == ss.WRITE_DATA:
            probe = km.run_job(desc, memory.read, self.client.win_base, self.client.win_limit, eps)
            beats = sorted(ss.written_beats(probe.writes))
            if beats:
                low = beats[int(rng.integers(0, len(beats)))]
                rules.append(memory.fail_writes(low, low + BEAT, plan.response, awid=0, count=1))
                flags["write_error"] = True
        if rng.random() < 0.3:
            memory.delay_reads(desc.a_addr, desc.a_addr + BEAT, int(rng.integers(1, 400)))
        return desc, flags, a, rules, None

    def post(self, plan):
        env = self.env
        client = self.client
        desc, flags, matrix, rules, intended = self.build(plan)
        job = client.post(desc, **flags)
        _, address, _, _ = client.pending[-1]
        if intended is not None and job.status != intended:
            raise RuntimeError(f"stimulus: {plan.flavor} descriptor ends {job.status}")
        job.soak_client = self.index
        job.soak_plan = plan
        job.soak_flavor = plan.flavor
        job.soak_matrix = matrix
        job.soak_rules = rules
        job.soak_seen = set()
        job.soak_beats = ss.written_beats(job.writes)
        job.soak_spans = {"read": [], "write": []}
        job.soak_before = {}
        env.live_entries[self.index][address] = job
        if job.status in (km.BAD_DESC, km.WINDOW_ERR):
            # the ranges of an earlier job in this entry would be checked at this record
            env.job_ranges.pop(address, None)
        else:
            n = desc.order
            job.soak_spans["read"].append((desc.a_addr, desc.a_addr + km.round_up(km.a_bytes(n), BEAT)))
            job.soak_spans["write"].append((desc.l_addr, desc.l_addr + km.l_bytes(n)))
            if desc.opcode == 1:
                job.soak_spans["read"].append((desc.b_addr, desc.b_addr + km.b_bytes(desc)))
                job.soak_spans["write"].append((desc.b_addr, desc.b_addr + km.b_bytes(desc)))
            # a reused slot still holds the outputs of its earlier job
            for low, high in job.soak_spans["write"]:
                job.soak_before[low] = env.memory.read(low, high - low)
            env.live_jobs.append(job)
            self.slot_jobs[desc.a_addr] = job
        self.posted += 1
        return job

    def take_plans(self, count, allow_eps=True):
        """The next plans, padded with factor jobs once the planned ones run out."""
        taken = []
        skipped = []
        while len(taken) < count:
            plan = self.plans.popleft() if self.plans else ss.Plan(ss.FACTOR)
            if not allow_eps and plan.flavor in ss.EPS_FLAVORS:
                skipped.append(plan)
            else:
                taken.append(plan)
        self.plans.extendleft(reversed(skipped))
        return taken

    async def make_room(self, entries):
        keep = max(0, self.client.ring.size - 1 - entries)
        if len(self.client.pending) > keep:
            return await self.collect(keep=keep)
        return True

    async def post_batch(self, allow_eps=True, count=None):
        plans = self.take_plans(count if count is not None else self.batch_size(), allow_eps)
        client = self.client
        for plan in plans:
            self.post(plan)
            if self.rng.integers(0, 4) == 0:
                await client.ring_doorbell()
        await client.ring_doorbell()
        return len(plans)

    # epsilon

    def epsilon_safe(self, value):
        """True when no pending job ends differently under EPSILON value."""
        for _, _, _, job in self.client.pending:
            if job.result is None or job.soak_matrix is None:
                continue
            other = km.factor(job.soak_matrix, job.desc.order, job.desc.afrac, value)
            if (other.status, other.fail_col) != (job.result.status, job.result.fail_col):
                return False
        return True

    async def change_epsilon(self):
        for _ in range(6):
            value = int(self.rng.choice(EPSILONS))
            if value != self.client.epsilon and self.epsilon_safe(value):
                await self.env.client_write(self.index, km.EPSILON, value)
                self.client.epsilon = value
                self.env.count("epsilon_change")
                return True
        self.env.count("epsilon_change_skipped")
        return False

    # drain, discard and enable

    def check_untouched(self, label):
        env = self.env
        for index, address, _, job in self.client.pending:
            env.check(env.untouched(address, address + BEAT),
                      f"client {self.index} {label}: entry {index} overwritten before it ran")
            for low, high in job.soak_spans["write"]:
                env.check(env.memory.read(low, high - low) == job.soak_before[low],
                          f"client {self.index} {label}: output of entry {index} written before it ran")

    def discard_pending(self):
        """Forget the entries a ring write drops, which must then never run."""
        env = self.env
        dropped = []
        for _, address, _, job in self.client.pending:
            for low, before in job.soak_before.items():
                env.expected[low - MEM_BASE : low - MEM_BASE + len(before)] = before
            for rule in job.soak_rules:
                rule["count"] = 0
            env.live_entries[self.index].pop(address, None)
            if job in env.live_jobs:
                env.live_jobs.remove(job)
            self.discarded += 1
            dropped.append(job.soak_plan)
        self.client.pending.clear()
        # software posts the dropped work again on the new ring
        self.plans.extendleft(reversed(dropped))

    async def reconfigure(self):
        """New ring size, after a refused enable with the ring outside the window."""
        env = self.env
        c = self.index
        client = self.client
        ring_end = client.ring.base + BEAT * client.ring.size
        await env.client_write(c, km.WIN_LIMIT, ring_end - BEAT, privileged=True)
        env.windows[c] = (client.win_base, ring_end - BEAT)
        refused = await env.client_write(c, km.CTRL, 1)
        env.check(refused, f"client {c}: enable accepted with the ring outside the window")
        await env.client_write(c, km.WIN_LIMIT, client.win_limit, privileged=True)
        env.windows[c] = (client.win_base, client.win_limit)
        self.discard_pending()
        await client.resize(int(self.rng.choice(RING_SIZES)))
        env.count("ring_reconfigured")

    async def before_enable(self):
        if self.rng.integers(0, 2):
            await self.change_epsilon()
        if self.rng.integers(0, 3) == 0 or not self.env.tally.get("ring_reconfigured"):
            await self.reconfigure()

    # episodes

    async def epsilon(self, _):
        await self.post_batch(allow_eps=False)
        await ClockCycles(self.env.dut.clk, int(self.rng.integers(1, 400)))
        if self.client.pending and await self.change_epsilon():
            self.env.count("epsilon_change_in_flight")
        return await self.collect(keep=int(self.rng.integers(0, 3)))

    async def run(self):
        env = self.env
        await env.client_write(self.index, km.WEIGHT, int(self.rng.integers(1, 16)), privileged=True)
        await self.client.configure(irq_enable=int(self.rng.integers(0, 8)))
        ok = True
        for kind, argument in self.episodes:
            ok = await getattr(self, kind)(argument) and ok
            if not ok:
                break
        while ok and self.plans:
            ok = await self.plain(None)
        ok = ok and await self.collect()
        self.done = True
        return ok


def check_records_once(env, clients):
    for client in clients:
        start, end = env.record_ranges[client.index]
        expected = {}
        for address in client.retired:
            if start <= address < end:
                expected[address] = expected.get(address, 0) + 1
        seen = {a: n for a, n in env.monitor.record_writes.items() if start <= a < end}
        for address in sorted(set(seen) | set(expected)):
            if seen.get(address, 0) != expected.get(address, 0):
                env.error(f"client {client.index} entry {(address - start) // BEAT}: "
                          f"{seen.get(address, 0)} record writes, expected {expected.get(address, 0)}")


def tally_results(env, soak_clients):
    """Count what the retired records show, so a dropped job counts nothing."""
    names = {km.READ_ERR: "read", km.WRITE_ERR: "write"}
    for soak in soak_clients:
        for job, seen in soak.client.results:
            status = km.decode_record(seen)["status"]
            env.count(f"status_{km.STATUS_NAMES.get(status, status)}")
            if job.desc.opcode == 1 and job.status not in (km.BAD_DESC, km.WINDOW_ERR):
                env.count("solve")
            if job.soak_flavor in ss.EPS_FLAVORS and job.result is not None:
                env.count(f"{job.soak_flavor}_{km.STATUS_NAMES[job.result.status]}")
            if job.soak_rules and status in names:
                response = "slverr" if job.soak_plan.response == ss.SLVERR else "decerr"
                env.count(f"{job.soak_flavor}_{response}")


# stimulus that every seed must have delivered
REQUIRED_TALLY = [
    "read_a_slverr", "read_a_decerr", "read_b_slverr", "read_b_decerr", "write_data_slverr",
    "write_data_decerr", "desc_halt_slverr", "desc_halt_decerr", "record_halt_slverr",
    "record_halt_decerr", "disable", "epsilon_change_in_flight", "weight_change", "ring_reconfigured",
    "eps_at_NOT_PD", "eps_above_DONE", "status_BAD_DESC", "status_WINDOW_ERR", "status_NOT_PD", "solve",
]


def check_mix(env):
    missing = missing_stimulus(env, REQUIRED_TALLY)
    orders = {name for name in env.coverage if name.startswith("order_")}
    env.count("orders", len(orders))
    env.check(not missing, f"stimulus: the seed lacks {', '.join(missing)}")


async def final_checks(env, soak_clients):
    clients = [s.client for s in soak_clients]
    await retire_all(env, clients)
    for address in GLOBAL_REGISTERS:
        await env.read_reg(address, label="end: ")
    for c in CLIENTS:
        for offset in km.CLIENT_REGISTERS.values():
            await env.read_reg(km.client_address(c, offset), label="end: ")
    env.check_irq("end: ")
    check_records_once(env, clients)
    check_rules(env, soak_clients)
    tally_results(env, soak_clients)
    check_mix(env)
    env.check_memory("soak")
    for c in CLIENTS:
        env.check(not env.live_entries[c], f"client {c}: {len(env.live_entries[c])} entries never recorded")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_soak(dut):
    env = SoakEnv(dut, SEED)
    rng = env.rng

    # memory latency and backpressure of this seed
    memory = env.memory
    for index, channel in enumerate((memory.aw, memory.w, memory.b, memory.ar, memory.r)):
        channel.set_pause_generator(pause_pattern(SEED * 16 + index, float(rng.uniform(0.0, 0.5))))
    memory.b_jitter = int(rng.integers(0, 120))
    await env.reset()

    plans = ss.plan_jobs(rng, km.NUM_CLIENTS, JOBS)
    episodes = plan_episodes(rng, CLIENTS, JOBS, REQUIRED_EPISODES, RANDOM_EPISODES)
    soak_clients = []
    for c in CLIENTS:
        size = int(rng.choice(RING_SIZES))
        epsilon = int(rng.choice(EPSILONS))
        soak_clients.append(SoakClient(env, c, rng, plans[c], episodes[c], size, epsilon))
        base, limit = ss.window_of(c)
        memory.delay_reads(base, base + RING_AREA, int(rng.integers(0, 150)))

    limit = WATCHDOG
    outcome = "fail"
    try:
        async def body():
            agitator = cocotb.start_soon(reweigh(env, rng, soak_clients))
            tasks = [cocotb.start_soon(s.run()) for s in soak_clients]
            results = [await task for task in tasks]
            await agitator
            env.check(all(results), "a client stalled")
            await final_checks(env, soak_clients)

        await with_timeout(body(), limit * CLOCK_NS, "ns")
        outcome = "pass" if not env.errors else "fail"
    except SimTimeoutError:
        outcome = "hang"
        env.error(f"seed {SEED} still running after {limit} cycles")
    finally:
        retired = sum(s.retired for s in soak_clients)
        discarded = sum(s.discarded for s in soak_clients)
        injected = {k: v for k, v in sorted(env.tally.items())}
        errors = sum(v for k, v in injected.items()
                     if k.startswith(("read_", "write_", "desc_halt", "record_halt"))
                     or k in ("status_BAD_DESC", "status_WINDOW_ERR"))
        env.log.info(
            f"SOAK seed={SEED} jobs={retired} discarded={discarded} clients={km.NUM_CLIENTS} "
            f"errors={errors} outcome={outcome} cycles={cycle_now()} "
            f"detail={','.join(f'{k}:{v}' for k, v in injected.items())}"
        )
    env.finish()
