import os
import cocotb
from cocotb.triggers import ClockCycles, First, Lock

import kc_model as km
import kc_qr_model as qm
import kc_qr_soak_stimulus as ss
from kc_env import BEAT, MEM_BASE, MEM_SIZE, cycle_now, pause_pattern
from kc_qr_env import QrClient, QrEnv, compare_registers, reset_in_traffic, window_of
from kc_soak import DECERR, RESPONSE_NAMES, SLVERR, Plan, SoakEpisodes, check_rules, missing_stimulus, plan_episodes, retire_all, reweigh
from test_kc_clients import check_records_once

SEED = int(os.environ.get("KC_SOAK_SEED", "1"))
JOBS = int(os.environ.get("KC_SOAK_JOBS", "24"))
IDLE_LIMIT = int(os.environ.get("KC_SOAK_IDLE_CYCLES", "100000"))
CLIENTS = range(km.NUM_CLIENTS)
STALL = 20000
RING_SIZES = (4, 8, 12, 16, 24, 32)
EPSILONS = (0, 0, 0, 1, 4, 16, 100, 1000)
DELAY_PIECE = 0x800

# episodes that every seed runs at least once, each on a random client
REQUIRED_EPISODES = [
    ("desc_halt", SLVERR), ("desc_halt", DECERR), ("record_halt", SLVERR), ("record_halt", DECERR),
    ("disable", None), ("disable", None),
]
RANDOM_EPISODES = ["plain"] * 6 + ["disable"] * 2 + ["desc_halt", "record_halt"]

# stimulus that every seed must have delivered, counted from the retired records
REQUIRED_TALLY = [
    "read_first_slverr", "read_first_decerr", "read_second_slverr", "read_second_decerr", "write_r_slverr",
    "write_r_decerr", "write_x_slverr", "write_x_decerr", "desc_halt_slverr", "desc_halt_decerr",
    "record_halt_slverr", "record_halt_decerr", "disable", "weight_change", "reset", "short", "special", "solved",
    "status_DONE", "status_RANK_DEF", "status_READ_ERR", "status_WRITE_ERR", "status_WINDOW_ERR",
    "status_BAD_DESC",
]

INTENDED = {ss.BAD_DESC: qm.BAD_DESC, ss.WINDOW_ERR: qm.WINDOW_ERR, ss.READ_FIRST: qm.READ_ERR,
            ss.READ_SECOND: qm.READ_ERR, ss.WRITE_R: qm.WRITE_ERR, ss.WRITE_X: qm.WRITE_ERR}


class SoakEnv(QrEnv):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.tally = {}
        self.steps = 0
        self.tallied = False
        self.profile = None

        # the model takes a write when it is issued, before the register port grants it, so a
        # client's register check holds back the agitator's WEIGHT writes
        self.weight_lock = Lock()

    def count(self, name, amount=1):
        self.tally[name] = self.tally.get(name, 0) + amount

    def draw_memory(self, rng):
        """Backpressure, response jitter and read latency of this seed."""
        memory = self.memory
        for index, channel in enumerate((memory.aw, memory.w, memory.b, memory.ar, memory.r)):
            channel.set_pause_generator(pause_pattern(self.seed * 16 + index, float(rng.uniform(0.0, 0.5))))
        delays = [(low, low + DELAY_PIECE, int(rng.integers(0, 300)))
                  for low in range(MEM_BASE, MEM_BASE + MEM_SIZE, DELAY_PIECE)]
        self.profile = (int(rng.integers(0, 120)), delays)
        self.apply_memory()

    def apply_memory(self):
        jitter, delays = self.profile
        self.memory.b_jitter = jitter
        for delay in delays:
            self.memory.delay_reads(*delay)


class SoakClient(SoakEpisodes):
    def __init__(self, env, index, rng, plans):
        super().__init__(env, index, rng, plans, STALL)
        self.epochs = []

    def results(self):
        return [result for client in self.epochs for result in client.results]

    async def configure(self, ring_size):
        """A fresh ring, EPSILON, weight and interrupt enables, then ENABLE."""
        env = self.env
        rng = self.rng
        self.client = QrClient(env, self.index, ring_size, int(rng.choice(EPSILONS)))
        self.epochs.append(self.client)
        await env.client_write(self.index, km.WEIGHT, int(rng.integers(1, 16)), privileged=True)
        await self.client.configure(irq_enable=int(rng.integers(0, 8)))

    # posting

    def post(self, plan):
        """Post one planned job, or give None while the arena has no room for it."""
        client = self.client
        task = ss.make_task(self.rng, self.index, plan, self.next_tag(), client.epsilon)
        if not client.room(task):
            return None
        task.address = client.allocate(BEAT * (task.rows + task.cols + 1))
        ss.resolve_offsets(task)
        rules = ss.arm_rules(self.rng, self.env.memory, task, plan.response)
        job = client.post(task)
        intended = INTENDED.get(task.flavor)
        if intended is not None and job.status != intended:
            raise RuntimeError(f"stimulus: {task.flavor} job ends {qm.STATUS_NAMES[job.status]}")
        job.soak_plan = plan
        job.soak_flavor = task.flavor
        job.soak_rules = rules
        self.posted += 1
        return job

    def take_plans(self, count):
        """The next plans, padded with good problems once the planned ones run out."""
        return [self.plans.popleft() if self.plans else Plan(ss.GOOD) for _ in range(count)]

    async def post_batch(self, count=None):
        """Post up to count jobs, fewer when the arena fills."""
        client = self.client
        count = self.batch_size() if count is None else min(count, client.free_entries())
        for _ in range(count):
            plan = self.take_plans(1)[0]
            if self.post(plan) is None:
                self.plans.appendleft(plan)
                break
            if self.rng.integers(0, 4) == 0:
                await client.ring_doorbell()
        await client.ring_doorbell()

    async def make_room(self, _):
        """The halts post their whole batch, so every earlier job retires first and the arena is free."""
        return await self.collect()

    # drain and enable

    def check_untouched(self, label):
        for index, address, _, _ in self.client.pending:
            self.env.check(self.env.untouched(address, address + BEAT),
                           f"client {self.index} {label}: entry {index} overwritten before it ran")

    async def before_enable(self):
        pass

    async def run(self, episodes, last):
        ok = True
        for kind, argument in episodes:
            self.env.steps += 1
            ok = await getattr(self, kind)(argument) and ok
            if not ok:
                break
        while ok and last and self.plans:
            self.env.steps += 1
            ok = await self.plain(None)
        ok = ok and await self.collect()
        self.done = True
        return ok

    def discard(self):
        """Forget the jobs a reset dropped, whose plans software posts again."""
        dropped = [job.soak_plan for _, _, _, job in self.client.pending]
        self.discarded += len(dropped)
        self.client.pending.clear()
        self.plans.extendleft(reversed(dropped))


def ring_sizes(rng):
    """Ring sizes of the four clients, one of them short enough to wrap in every stretch between resets."""
    sizes = [int(rng.choice(RING_SIZES)) for _ in CLIENTS]
    sizes[int(rng.integers(0, len(sizes)))] = min(RING_SIZES)
    return sizes


async def client_round(env, rng, soak_clients, segments, last):
    for soak in soak_clients:
        soak.done = False
    agitator = cocotb.start_soon(reweigh(env, rng, soak_clients))
    tasks = [cocotb.start_soon(soak.run(segment, last)) for soak, segment in zip(soak_clients, segments)]
    results = [await task for task in tasks]
    await agitator
    env.check(all(results), "a client stalled")
    return all(results)


async def reset_round(env, rng, soak_clients):
    """Every client posts work, and the block is reset while it runs."""
    dut = env.dut
    for soak in soak_clients:
        await soak.post_batch()
    await ClockCycles(dut.clk, int(rng.integers(50, 3000)))
    c = int(rng.integers(0, km.NUM_CLIENTS))
    await env.client_write(c, km.WEIGHT, int(rng.integers(1, 16)), privileged=True)
    env.count("weight_change")
    await ClockCycles(dut.clk, int(rng.integers(0, 500)))

    first = int(rng.integers(0, km.NUM_CLIENTS))
    await reset_in_traffic(env, [soak.client for soak in soak_clients], km.client_address(first, km.WIN_LIMIT),
                           window_of(first)[1])
    env.count("reset")
    env.steps += 1
    env.beat_strobes.clear()
    env.memory.clear_rules()
    env.apply_memory()
    for soak, size in zip(soak_clients, ring_sizes(rng)):
        soak.discard()
        await soak.configure(size)
    env.restrict_traffic()


def tally_results(env, soak_clients):
    """Count what the retired records show, so a dropped job counts nothing."""
    if env.tallied:
        return
    env.tallied = True
    for soak in soak_clients:
        for job, seen in soak.results():
            status = qm.decode_record(seen)["status"]
            env.count(f"status_{qm.STATUS_NAMES.get(status, status)}")
            flavor = job.soak_flavor
            if flavor in ss.READ_FLAVORS + ss.WRITE_FLAVORS and status == INTENDED[flavor]:
                env.count(f"{flavor}_{RESPONSE_NAMES[job.soak_plan.response]}")
                env.count("read" if flavor in ss.READ_FLAVORS else "write")
            elif flavor in (ss.SHORT, ss.SPECIAL):
                env.count(flavor)
            if status == qm.DONE and job.desc.opcode == 1:
                env.count("solved")


def check_mix(env):
    missing = missing_stimulus(env, REQUIRED_TALLY)
    env.check(not missing, f"stimulus: the seed lacks {', '.join(missing)}")


async def final_checks(env, soak_clients):
    clients = [s.client for s in soak_clients]
    await retire_all(env, clients)
    await compare_registers(env, "end: ")
    check_records_once(env, clients)
    check_rules(env, soak_clients)
    tally_results(env, soak_clients)
    check_mix(env)
    env.check_memory("soak")
    env.check_read_ids()


async def watchdog(env, soak_clients):
    """Returns once nothing has retired, started or reset for IDLE_LIMIT cycles."""
    last = None
    since = cycle_now()
    while True:
        await ClockCycles(env.dut.clk, 1000)
        progress = (env.steps, sum(len(s.results()) for s in soak_clients))
        if progress != last:
            last = progress
            since = cycle_now()
        elif cycle_now() - since > IDLE_LIMIT:
            return since


@cocotb.test(timeout_time=4 * (200000 + 20000 * JOBS) * 3, timeout_unit="ns")
async def test_qr_soak(dut):
    env = SoakEnv(dut, SEED)
    rng = env.rng
    env.draw_memory(rng)
    await env.reset()

    plans = ss.plan_jobs(rng, km.NUM_CLIENTS, JOBS)
    episodes = plan_episodes(rng, CLIENTS, JOBS, REQUIRED_EPISODES, RANDOM_EPISODES)
    soak_clients = [SoakClient(env, c, rng, plans[c]) for c in CLIENTS]
    for soak, size in zip(soak_clients, ring_sizes(rng)):
        await soak.configure(size)
    env.restrict_traffic()
    resets = int(rng.integers(1, 3))

    async def body():
        for round_index in range(resets + 1):
            last = round_index == resets
            segments = [stream[len(stream) * round_index // (resets + 1) : len(stream) * (round_index + 1) //
                               (resets + 1)] for stream in episodes]
            if not await client_round(env, rng, soak_clients, segments, last):
                return
            if not last:
                await reset_round(env, rng, soak_clients)
        await final_checks(env, soak_clients)

    outcome = "fail"
    try:
        run = cocotb.start_soon(body())
        dog = cocotb.start_soon(watchdog(env, soak_clients))
        await First(run.complete, dog.complete)
        if run.done():
            dog.cancel()
            run.result()
            outcome = "pass" if not env.errors else "fail"
        else:
            run.cancel()
            outcome = "hang"
            env.error(f"seed {SEED}: no record retired and no episode started from cycle {dog.result()} on, "
                      f"{IDLE_LIMIT} cycles")
    finally:
        tally_results(env, soak_clients)
        t = env.tally
        errors = {
            "read": t.get("read", 0),
            "write": t.get("write", 0),
            "bad_desc": t.get("status_BAD_DESC", 0),
            "window": t.get("status_WINDOW_ERR", 0),
            "desc_halt": t.get("desc_halt_slverr", 0) + t.get("desc_halt_decerr", 0),
            "record_halt": t.get("record_halt_slverr", 0) + t.get("record_halt_decerr", 0),
        }
        env.log.info(
            f"SOAK seed={SEED} jobs={sum(s.posted for s in soak_clients)} "
            f"records={sum(len(s.results()) for s in soak_clients)} discarded={sum(s.discarded for s in soak_clients)} "
            f"clients={km.NUM_CLIENTS} errors={sum(errors.values())} "
            + " ".join(f"{name}={value}" for name, value in errors.items())
            + f" disables={t.get('disable', 0)} resets={t.get('reset', 0)} weights={t.get('weight_change', 0)} "
            f"outcome={outcome} cycles={cycle_now()} "
            f"detail={','.join(f'{k}:{v}' for k, v in sorted(t.items()))}"
        )
    env.finish()
