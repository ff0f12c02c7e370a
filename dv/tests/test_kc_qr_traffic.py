import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import kc_model as km
import kc_qr_model as qm
from kc_env import BEAT, LATENCY, cycle_now, value_of
from kc_measure import burst_pauses, figure, steady_memory
from kc_qr_env import STALL_BUDGET, Task, conclude, random_problem, run_batch, run_together, setup, window_of
from test_kc_clients import check_records_once, covered, spans
from test_kc_qr_clients import SLVERR, DECERR, check_statuses, good_tasks, halt_and_resume, held

# drain bound per job, interface specification section "Registers"
DRAIN_LIMIT = 57344
JOBS = 130
SPANS = 3
SLOT_BITS = 4
HALT_BITS = 0x34
RECORD_HOLD = 4000
TAG_LIMIT_JOBS = 60
HELD_JOBS = 60
HELD_OTHER_JOBS = 16
HELD_HOLD = 30000
SKID_ROUNDS = 16
SKID_STREAM = 12
SKID_MEETINGS = 40

# kc_qr_bind_t from its top bit down
BIND_FIELDS = (("slot", 4), ("tag", (qm.JOB_TAGS - 1).bit_length()), ("client", 2), ("opcode", 4), ("rows", 7),
               ("cols", 4), ("epsilon", 16), ("a_addr", 32), ("r_addr", 32), ("x_addr", 32))


def unpack(value, fields):
    result = {}
    for name, width in reversed(fields):
        result[name] = value & ((1 << width) - 1)
        value >>= width
    return result


class SlotProbe:
    """Binds and job ends of the slots, sampled at every clock."""

    def __init__(self, env):
        self.env = env
        scheduler = env.dut.u_kc_qr.u_sched
        sequencer = env.dut.u_kc_qr.u_seq
        self.bind_valid = scheduler.bind_valid_o
        self.bind = scheduler.bind_o
        self.end_valid = sequencer.job_end_valid_o
        self.end = sequencer.job_end_o
        width = sum(w for _, w in BIND_FIELDS)
        self.end_shift = len(self.end.value) - SLOT_BITS
        self.held = {}
        self.last = {}
        self.jobs = []
        self.reuses = []
        self.same_cycle = 0

        # a bind that cannot be decoded is reported once and not sampled
        self.usable = len(self.bind.value) == width
        env.check(self.usable, f"bind_o is {len(self.bind.value)} bits, kc_qr_bind_t has {width}")
        if self.usable:
            cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if value_of(dut.rst_ni) != 1:
                self.held.clear()
                self.last.clear()
                continue
            now = cycle_now()

            # a job end frees its slot before a bind in the same cycle is looked at
            if value_of(self.end_valid) == 1:
                slot = (value_of(self.end) or 0) >> self.end_shift
                job = self.held.pop(slot, None)
                if job is None:
                    self.env.error(f"job end of slot {slot}, which holds no job")
                else:
                    job["end"] = now
                    self.jobs.append(job)
                    self.last[slot] = job

            if value_of(self.bind_valid) == 1:
                job = unpack(value_of(self.bind) or 0, BIND_FIELDS)
                job["cycle"] = now
                slot = job["slot"]
                if slot in self.held:
                    self.env.error(f"slot {slot} bound to client {job['client']} while client "
                                   f"{self.held[slot]['client']} still holds it")
                previous = self.last.get(slot)
                if previous is not None and previous["end"] == now - 1:
                    self.reuses.append((previous, job))
                elif previous is not None and previous["end"] == now:
                    self.same_cycle += 1
                self.held[slot] = job

    def of_client(self, client):
        return [job for job in self.jobs if job["client"] == client]

    def holding(self, client):
        return [job for job in self.held.values() if job["client"] == client]


async def traffic(dut, seed, count, ring_size=24, weights=None):
    env, rng, clients = await setup(dut, seed, count, ring_size)
    for client, weight in zip(clients, weights or ()):
        await env.client_write(client.index, km.WEIGHT, weight, privileged=True)
    return env, rng, clients, SlotProbe(env)


async def finish(env, probe, clients, label):
    for client in clients:
        await client.sync_head()
        env.check(not client.pending, f"{label}: client {client.index} has {len(client.pending)} records missing")
    await ClockCycles(env.dut.clk, 2)

    # every record of these tests comes from a job that held a slot
    if probe is not None and probe.usable:
        for client in clients:
            ended = len(probe.of_client(client.index))
            env.check(ended == len(client.results), f"{label}: client {client.index} has {ended} job ends for "
                      f"{len(client.results)} records")
        env.check(not probe.held, f"{label}: slots {sorted(probe.held)} still held at the end")
    for c in range(km.NUM_CLIENTS):
        for offset in km.CLIENT_REGISTERS.values():
            await env.read_reg(km.client_address(c, offset), label=f"{label} end: ")
    check_records_once(env, clients)
    conclude(env, label)


def problem_of(rng, tag, rows, cols, opcode=None):
    a, b = random_problem(rng, rows, cols)
    return Task(a, b, int(rng.integers(0, 2)) if opcode is None else opcode, tag)


def record_cycles(env, client):
    return [event[0] for event in env.monitor.trace if event[1] == "aw" and event[2] == 1 + client.index]


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def test_qr_traffic_mixed(dut):
    env, rng, clients, probe = await traffic(dut, 1101, 4, weights=(3, 1, 7, 2))
    memory = env.memory

    # bursts of stalls on every channel, and slow reads in parts of each window
    for index, channel in enumerate((memory.aw, memory.w, memory.b, memory.ar, memory.r)):
        channel.set_pause_generator(burst_pauses(1101 * 8 + index, (1, 12 + 8 * index), (2, 40)))
    for client in clients:
        low, high = window_of(client.index)
        for start in range(low, high, 0x800):
            memory.delay_reads(start, start + 0x800, int(rng.integers(0, 250)))
    memory.b_jitter = 50

    # the corner sizes go to every client, at random places in its batch
    batches = []
    for client in clients:
        base = 0xB000 + 0x100 * client.index
        shapes = [(1, 1), (64, 8), (1, 8), (64, 1), (3, 7)]
        shapes += [(int(rng.integers(1, 65)), int(rng.integers(1, 9))) for _ in range(27)]
        order = rng.permutation(len(shapes))
        tasks = [problem_of(rng, base + i, *shapes[k], opcode=i % 2) for i, k in enumerate(order)]
        batches.append((client, tasks))
    await run_together(env, batches)
    memory.clear_rules()

    for client in clients:
        opcodes = {job.desc.opcode for job, _ in client.results}
        env.check(opcodes == {0, 1}, f"mixed: client {client.index} ran opcodes {opcodes}")
    busy = {job["client"] for job in probe.jobs}
    env.check(busy == set(range(4)), f"mixed: only clients {sorted(busy)} were bound to slots")
    env.check(all(len(c.results) == 32 for c in clients), "mixed: records missing")
    await finish(env, probe, clients, "mixed")


def cost_shares(env, clients, start, end):
    """Each client's share of the m * n charged by the records issued in [start, end)."""
    costs = []
    for client in clients:
        jobs = [job for job, _ in client.results]
        cycles = record_cycles(env, client)
        costs.append(sum(job.desc.rows * job.desc.cols for job, cycle in zip(jobs, cycles) if start <= cycle < end))
    total = max(sum(costs), 1)
    return [round(cost / total, 3) for cost in costs]


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def test_qr_traffic_weight_change(dut):
    env, rng, clients, probe = await traffic(dut, 1201, 4, ring_size=32)
    env.monitor.trace = []
    batches = [(c, [problem_of(rng, 0xC000 + 0x100 * c.index + i, int(rng.integers(16, 33)), int(rng.integers(4, 9)))
                    for i in range(JOBS)]) for c in clients]
    run = cocotb.start_soon(run_together(env, batches))

    async def wait_records(count):
        target = sum(len(c.results) for c in clients) + count
        while sum(len(c.results) for c in clients) < target:
            await ClockCycles(dut.clk, 50)

    # the heavy client moves while every client has jobs in flight
    phases = []
    await wait_records(12)
    for weights in ((15, 1, 1, 1), (1, 1, 15, 1)):
        in_flight = [len(c.pending) for c in clients]
        env.check(min(in_flight) > 0, f"weights {weights}: jobs in flight {in_flight}")
        for client, weight in zip(clients, weights):
            await env.client_write(client.index, km.WEIGHT, weight, privileged=True)

        # refused writes leave the weight alone
        await env.client_write(1, km.WEIGHT, 0, privileged=True)
        await env.client_write(1, km.WEIGHT, 16, privileged=True)
        await env.client_write(1, km.WEIGHT, 9)
        await env.client_read(1, km.WEIGHT)

        # the round that was running keeps the old weights, and its length is not
        # specified, so the share is counted in spans of 40 records and the last one judged
        changed = cycle_now()
        windows = []
        for _ in range(SPANS):
            start = cycle_now()
            await wait_records(40)
            windows.append((start, cycle_now()))
        backlog = [len(c.pending) for c in clients]
        env.check(min(backlog) > 0, f"weights {weights}: a client ran dry in the measured spans, {backlog}")
        phases.append((weights, changed, windows))
    for client in clients:
        await env.client_write(client.index, km.WEIGHT, 1, privileged=True)
    await run

    for weights, changed, windows in phases:
        heavy = weights.index(15)
        for start, end in windows:
            shares = cost_shares(env, clients, start, end)
            env.log.info(f"weights {weights} from cycle {changed}: cost shares {shares} in cycles {start} to {end}")
        others = [share for c, share in enumerate(shares) if c != heavy]
        env.check(shares[heavy] > max(others), f"weights {weights}: shares {shares} in cycles {start} to {end}")
    env.check(all(len(c.results) == JOBS for c in clients), "weight change: records missing")
    env.monitor.trace = None
    await finish(env, probe, clients, "weight change")


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def test_qr_traffic_disable_drain(dut):
    env, rng, clients, probe = await traffic(dut, 1301, 4)
    victim = clients[3]
    c = victim.index
    await env.client_write(c, km.IRQ_ENABLE, km.IRQ_DRAINED)
    env.monitor.trace = []
    low, high = window_of(c)

    def owned(kind, awid, address):
        return awid == 1 + c or (address is not None and low <= address < high)

    # client 3 fills most slots before the other three arrive and saturate the rest
    for i in range(23):
        victim.post(problem_of(rng, 0xD300 + i, int(rng.integers(40, 65)), int(rng.integers(6, 9))))
    await victim.ring_doorbell()
    while len(probe.holding(c)) < 10:
        await ClockCycles(dut.clk, 10)
    loads = [cocotb.start_soon(run_batch(env, client, [problem_of(rng, 0xD000 + 0x100 * client.index + i,
                                                                  int(rng.integers(32, 65)), 8) for i in range(30)],
                                         STALL_BUDGET))
             for client in clients[:3]]
    while min(len(probe.holding(other.index)) for other in clients[:3]) < 1:
        await ClockCycles(dut.clk, 10)

    # disable, then wait for DRAINED on the irq line, which carries nothing else
    holding = len(probe.holding(c))
    disabled = cycle_now()
    await env.client_write(c, km.CTRL, 0)
    while not value_of(dut.irq) >> c & 1:
        await RisingEdge(dut.clk)
        if cycle_now() - disabled > 20 * DRAIN_LIMIT:
            env.error("drain: client 3 did not drain")
            break
    drained = cycle_now()
    env.model.became_drained(c)
    saturated = [len(client.pending) for client in clients[:3]]
    env.check(min(saturated) > 0, f"drain: a loading client ran dry before the drain, {saturated}")
    env.check(not probe.holding(c), f"drain: DRAINED with {len(probe.holding(c))} jobs in slots")

    # each job from the later of the disable and its bind to its job end
    waits = spans(env.monitor.trace, owned)
    nets = []
    for job in probe.of_client(c):
        if job["end"] < disabled:
            continue
        start = max(disabled, job["cycle"])
        nets.append(job["end"] - start - covered(waits, start, job["end"]))
    total = drained - disabled
    net_total = total - covered(waits, disabled, drained)
    env.log.info(f"drain: {holding} jobs in slots at the disable, {len(nets)} released after it, net cycles {nets}")
    env.check(nets, "drain: no job of client 3 held a slot at the disable")
    worst = max(nets, default=0)
    figure("QR drain, longest job net of memory time", worst, f"<= {DRAIN_LIMIT}", "cycles")
    figure("QR drain, whole drain", total, unit="cycles")
    figure("QR drain, whole drain net of memory time", net_total, f"<= {DRAIN_LIMIT} x {len(nets)}", "cycles")
    env.check(worst <= DRAIN_LIMIT, f"drain: a job held its slot {worst} cycles net of memory time")
    env.check(net_total <= DRAIN_LIMIT * max(len(nets), 1), f"drain: {net_total} cycles net for {len(nets)} jobs")
    env.monitor.trace = None

    # nothing moves while drained
    head = await victim.sync_head()
    await ClockCycles(dut.clk, 1500)
    env.check(await victim.sync_head() == head and victim.pending, f"drain: HEAD moved from {head} while drained")
    for _, address, _, _ in victim.pending:
        env.check(env.untouched(address, address + BEAT), f"drain: entry at 0x{address:08x} overwritten")
    for offset in km.CLIENT_REGISTERS.values():
        await env.read_reg(km.client_address(c, offset), label="drained: ")

    await env.client_write(c, km.IRQ_STATUS, km.IRQ_DONE | km.IRQ_DRAINED)
    await victim.enable()
    await victim.collect(STALL_BUDGET)
    for load in loads:
        await load
    env.check(len(victim.results) == 23, f"drain: {len(victim.results)} records of 23")
    await finish(env, probe, clients, "disable and drain")


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def test_qr_traffic_read_error(dut):
    env, rng, clients, probe = await traffic(dut, 1401, 4)
    env.monitor.trace = []
    victim = clients[1]

    # second reads of rows 30 and 63 fail while their problems rotate, a short problem fails in its only read
    tasks = good_tasks(rng, 20, 0xE100, rows=(9, 65))
    rules = []
    expected = {}
    for position, (m, n, row, skip, response, whole) in ((8, (48, 6, 30, 1, SLVERR, True)),
                                                         (14, (12, 4, 5, 0, DECERR, False)),
                                                         (18, (64, 8, 63, 1, SLVERR, False))):
        task = problem_of(rng, 0xE180 + position, m, n)
        task.read_error = True
        base = victim.pin(task)
        rules.append(env.memory.fail_reads(base + BEAT * row, base + BEAT * (row + 1), response, whole, 1, skip))
        tasks.insert(position, task)
        expected[task.tag] = qm.READ_ERR

    hit = {}

    async def first_hit():
        while not rules[0]["hits"]:
            await RisingEdge(dut.clk)
        hit["cycle"] = cycle_now()
        hit["pending"] = [len(client.pending) for client in clients]
        hit["slots"] = [len(probe.holding(client.index)) for client in clients]

    watch = cocotb.start_soon(first_hit())
    others = [(client, good_tasks(rng, 20, 0xE000 + 0x100 * client.index)) for client in (clients[0], clients[2],
                                                                                        clients[3])]
    await run_together(env, [(victim, tasks)] + others)
    watch.cancel()
    env.memory.clear_rules()

    check_statuses(env, clients, expected, "read error")
    env.check(all(rule["hits"] for rule in rules), f"read error: rules hit {[len(r['hits']) for r in rules]}")
    if "cycle" in hit:
        env.log.info(f"read error at cycle {hit['cycle']}: jobs posted {hit['pending']}, slots held {hit['slots']}")
        for client, _ in others:
            after = sum(1 for cycle in record_cycles(env, client) if cycle > hit["cycle"])
            env.check(hit["pending"][client.index] and after, f"read error: client {client.index} had "
                      f"{hit['pending'][client.index]} jobs posted and wrote {after} records after the error")
    env.check(all(len(c.results) == 20 for c, _ in others), "read error: other clients' records missing")
    env.monitor.trace = None
    await finish(env, probe, clients, "read error")


async def ring_outside_window(env, client, rng):
    """Window and ring writes refused while enabled, enable refused with the ring outside the window."""
    c = client.index
    label = f"ring window client {c}"
    ring_end = client.ring.base + BEAT * client.ring.size

    await run_batch(env, client, good_tasks(rng, 6, 0xF300), STALL_BUDGET)
    for offset, value in ((km.WIN_LIMIT, ring_end - BEAT), (km.WIN_BASE, client.win_base + BEAT),
                          (km.RING_BASE, client.ring.base + BEAT)):
        refused = await env.client_write(c, offset, value, privileged=True)
        env.check(refused, f"{label}: write 0x{offset:02x} accepted while enabled")
    await client.disable()

    # work is posted first, so a fetch after the refused enable would show
    for task in good_tasks(rng, 4, 0xF310):
        client.post(task)
    await client.ring_doorbell()
    fetched = len([e for e in env.monitor.trace if e[1] == "ar" and client.ring.base <= e[3] < ring_end])
    for offset, value, window in ((km.WIN_LIMIT, ring_end - BEAT, (client.win_base, ring_end - BEAT)),
                                  (km.WIN_BASE, client.win_base + BEAT, (client.win_base + BEAT, client.win_limit))):
        await env.client_write(c, offset, value, privileged=True)
        env.windows[c] = window
        refused = await env.client_write(c, km.CTRL, 1)
        env.check(refused, f"{label}: enable accepted with window {window[0]:08x} to {window[1]:08x}")
        await ClockCycles(env.dut.clk, 300)
        await env.client_read(c, km.STATUS)
        await env.client_write(c, km.WIN_BASE, client.win_base, privileged=True)
        await env.client_write(c, km.WIN_LIMIT, client.win_limit, privileged=True)
        env.windows[c] = (client.win_base, client.win_limit)
    now = len([e for e in env.monitor.trace if e[1] == "ar" and client.ring.base <= e[3] < ring_end])
    env.check(now == fetched, f"{label}: {now - fetched} descriptor reads while the enable was refused")
    head = client.head
    env.check(await client.sync_head() == head and len(client.pending) == 4, f"{label}: HEAD moved from {head}")

    await client.enable()
    await client.collect(STALL_BUDGET)
    env.check(not client.pending, f"{label}: records missing after the enable")


def failed_fetch(env, client, index, response):
    """Fail the descriptor read of one entry, and give the call that names the first entry of that read."""
    address = client.ring.entry_address(index)
    rule = env.memory.fail_reads(address, address + BEAT, response)

    def first_entry():
        hits = rule["hits"]
        env.check(len(hits) == 1, f"client {client.index}: descriptor read failed {len(hits)} times")
        return (hits[0] - client.ring.base) // BEAT if hits else 0

    return first_entry


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def test_qr_traffic_halts(dut):
    env, rng, clients, probe = await traffic(dut, 1501, 4)
    env.monitor.trace = []
    for c in (1, 2):
        await env.client_write(c, km.IRQ_ENABLE, km.IRQ_ERROR)

    # client 1 loses record 5, client 2 the descriptor read of entry 13
    record = clients[1].ring.entry_address(5)
    env.memory.fail_writes(record, record + BEAT, SLVERR, awid=2, count=1)
    first_of_failed_read = failed_fetch(env, clients[2], 13, DECERR)

    async def halt_then_clean(client, cause, fail_index, label):
        tags = 0xF000 + 0x100 * client.index
        await halt_and_resume(env, client, good_tasks(rng, 20, tags), cause, fail_index, label)
        await run_batch(env, client, good_tasks(rng, 12, tags + 0x80), STALL_BUDGET)
        status = await env.client_read(client.index, km.STATUS)
        env.check(status & HALT_BITS == 0, f"{label}: STATUS 0x{status:x} after the clean batch")

    background = cocotb.start_soon(run_batch(env, clients[0], good_tasks(rng, 40, 0xF000), STALL_BUDGET))
    runs = [
        cocotb.start_soon(halt_then_clean(clients[1], km.HALT_RECORD_WRITE, lambda: 5, "record error")),
        cocotb.start_soon(halt_then_clean(clients[2], km.HALT_DESC_READ, first_of_failed_read, "descriptor error")),
        cocotb.start_soon(ring_outside_window(env, clients[3], rng)),
    ]
    for run in runs + [background]:
        await run
    env.memory.clear_rules()
    env.check(all(len(c.results) == 32 for c in clients[1:3]), "halts: records missing")
    env.monitor.trace = None
    await finish(env, probe, clients, "halts")


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def test_qr_traffic_slot_reuse(dut):
    env, rng, clients, probe = await traffic(dut, 1601, 4, ring_size=32)

    # long problems on two clients, m < n on the other two
    # the long ones stay below 57 rows, so that the arena never wraps over the pinned rows of a later one
    batches = []
    for client in clients[:2]:
        batches.append((client, [problem_of(rng, 0xA000 + 0x100 * client.index + i, int(rng.integers(24, 57)), 8)
                                 for i in range(30)]))

    # some long problems of client 0 fail in the second read of their last row, mid-rotation
    failed = {}
    for task in batches[0][1][2::5]:
        task.read_error = True
        base = clients[0].pin(task)
        last = base + BEAT * (task.rows - 1)
        env.memory.fail_reads(last, last + BEAT, SLVERR, False, 1, 1)
        failed[base] = task.tag
    for client in clients[2:]:
        tasks = []
        for i in range(60):
            n = int(rng.integers(2, 9))
            m = int(rng.integers(1, n)) if i % 4 else int(rng.integers(1, 9))
            tasks.append(problem_of(rng, 0xA000 + 0x100 * client.index + i, m, n))
        batches.append((client, tasks))
    await run_together(env, batches)
    env.memory.clear_rules()
    check_statuses(env, clients, dict.fromkeys(failed.values(), qm.READ_ERR), "slot reuse")

    # returned rows of every m < n problem, from memory against the specification
    short = 0
    for client in clients[2:]:
        for job, record in ((job, qm.decode_record(seen)) for job, seen in client.results):
            m, n = job.desc.rows, job.desc.cols
            if m >= n:
                continue
            short += 1
            env.check(record["status"] == qm.RANK_DEF, f"tag 0x{job.desc.user_tag:04x} {m}x{n}: "
                      f"{qm.describe_record(record)}")
            zero_rows = sum(1 for j in range(n) if not any(env.memory.read(job.desc.r_addr + BEAT * j, BEAT)))
            env.check(zero_rows >= n - m, f"tag 0x{job.desc.user_tag:04x} {m}x{n}: {zero_rows} zero R rows")

    # reuse the cycle after a job end, across clients, and by an m < n problem
    crossing = [(old, new) for old, new in probe.reuses if old["client"] != new["client"]]
    short_after_long = [(old, new) for old, new in crossing if new["rows"] < new["cols"] and old["cols"] > new["rows"]]
    after_error = [(old, new) for old, new in probe.reuses if old["client"] == 0 and old["a_addr"] in failed]
    env.log.info(f"slot reuse: {len(probe.reuses)} binds the cycle after a job end, {len(crossing)} across "
                 f"clients, {len(short_after_long)} of an m < n problem after a wider one of another client, "
                 f"{probe.same_cycle} in the cycle of the end, {len(after_error)} after a read error "
                 f"({sum(new['rows'] < new['cols'] for _, new in after_error)} of them m < n), {short} m < n problems, "
                 f"{len(probe.jobs)} jobs")
    env.check(probe.reuses, "slot reuse: no slot was bound the cycle after its job end")
    env.check(short_after_long, "slot reuse: no m < n problem took a slot the cycle after another client's job")
    env.check(after_error, "slot reuse: no slot was bound the cycle after a read error ended its job")

    # the short problems that took such a slot, by their rows address
    jobs = {(c.index, job.desc.a_addr): job for c in clients[2:] for job, _ in c.results}
    for _, new in short_after_long + [(old, new) for old, new in after_error if new["client"] >= 2]:
        job = jobs[(new["client"], new["a_addr"])]
        rows = [env.memory.read(job.desc.r_addr + BEAT * j, BEAT) for j in range(job.desc.cols)]
        for j, loaded in enumerate(job.problem.loaded):
            env.check(loaded or not any(rows[j]), f"tag 0x{job.desc.user_tag:04x}: empty R row {j} not zero")
    figure("QR slot bound the cycle after its job end", len(probe.reuses), unit="binds")
    figure("QR slot of one client bound the cycle after another client's job end", len(crossing), unit="binds")
    figure("QR m < n problem bound the cycle after a wider job of another client", len(short_after_long),
           unit="binds")
    await finish(env, probe, clients, "slot reuse")


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def test_qr_traffic_write_stall(dut):
    env, rng, clients, probe = await traffic(dut, 1701, 4, ring_size=32)
    memory = env.memory
    holds = {name: {"on": False} for name in ("aw", "w", "b")}
    for index, name in enumerate(holds):
        getattr(memory, name).set_pause_generator(held(holds[name], 1701 * 16 + index))

    # finished jobs fill the beat buffer while AW and W stall
    runs = [cocotb.start_soon(run_batch(env, client, good_tasks(rng, 10, 0x1700 + 0x100 * client.index, rows=(1, 13)),
                                        STALL_BUDGET)) for client in clients]
    holds["aw"]["on"] = holds["w"]["on"] = True
    await ClockCycles(dut.clk, 3000)
    holds["aw"]["on"] = holds["w"]["on"] = False
    for run in runs:
        await run

    # AW stalls in bursts while responses flow, so several clients' record heads complete before a record can go
    batches = [(client, good_tasks(rng, 12, 0x1740 + 0x100 * client.index, rows=(1, 9))) for client in clients]
    runs = [cocotb.start_soon(run_batch(env, client, tasks, STALL_BUDGET)) for client, tasks in batches]
    while not all(run.done() for run in runs):
        holds["aw"]["on"] = True
        await ClockCycles(dut.clk, 150)
        holds["aw"]["on"] = False
        await ClockCycles(dut.clk, 150)
    for run in runs:
        await run

    # responses held back, so the record heads of every client complete together when they resume
    batches = [(client, good_tasks(rng, 6, 0x1780 + 0x100 * client.index, rows=(1, 9))) for client in clients]
    holds["b"]["on"] = True
    runs = [cocotb.start_soon(run_batch(env, client, tasks, STALL_BUDGET)) for client, tasks in batches]
    await ClockCycles(dut.clk, 2000)
    holds["b"]["on"] = False
    for run in runs:
        await run

    env.check(all(len(c.results) == 28 for c in clients), "write stall: records missing")
    await finish(env, probe, clients, "write stall")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_traffic_tag_limit(dut):
    env, rng, clients, probe = await traffic(dut, 1751, 4, ring_size=64)

    # late responses keep the tags of client 0 after its single-beat jobs end
    memory = env.memory
    memory.b_jitter = 1500
    start = cycle_now()
    issued = []

    async def record_issues():
        presented = None
        while True:
            await RisingEdge(dut.clk)
            if value_of(dut.m_axi_awvalid) == 1 and value_of(dut.m_axi_awid) == 1:
                address = value_of(dut.m_axi_awaddr)
                if address != presented:
                    issued.append(cycle_now())
                presented = address if value_of(dut.m_axi_awready) != 1 else None
            else:
                presented = None

    watch = cocotb.start_soon(record_issues())
    tasks = [problem_of(rng, 0x17C0 + i, int(rng.integers(1, 5)), 1, opcode=0) for i in range(TAG_LIMIT_JOBS)]
    await run_batch(env, clients[0], tasks, STALL_BUDGET)
    watch.cancel()
    memory.b_jitter = 0

    # a job holds its tag from its dispatch, which comes before its bind, until the DMA takes its record, and
    # one record of the block can wait there before it is presented on AW
    binds = sorted(job["cycle"] for job in probe.of_client(0) if job["cycle"] >= start)
    held = [(sum(1 for bind in binds if bind <= cycle) - sum(1 for issue in issued if issue <= cycle), cycle)
            for cycle in binds]
    most, when = max(held, default=(0, 0))
    env.log.info(f"tag limit: client 0 had {most} jobs bound without a record on AW at cycle {when}, binds "
                 f"{[bind for bind in binds if when - 200 <= bind <= when]} and records presented "
                 f"{[issue for issue in issued if when - 200 <= issue <= when + 20]} near it")
    limit = qm.TAGS_PER_CLIENT + 1
    figure("QR jobs of one client bound without a record on AW", most, f"{qm.TAGS_PER_CLIENT} to {limit}")
    env.check(most <= limit, f"tag limit: client 0 had {most} jobs bound without a record on AW, at most {limit} "
              f"allowed")
    env.check(most >= qm.TAGS_PER_CLIENT, f"tag limit: client 0 had at most {most} jobs bound without a record on "
              f"AW, so its {qm.TAGS_PER_CLIENT} tags were never all held")
    env.check(len(clients[0].results) == TAG_LIMIT_JOBS, "tag limit: records missing")
    await finish(env, probe, clients, "tag limit")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_traffic_record_limit(dut):
    env, rng, clients, probe = await traffic(dut, 1771, 1, ring_size=64)
    client = clients[0]
    record_id = 1 + client.index

    # the client's record responses are held while 48 one-element jobs finish, so its open records reach the limit
    env.memory.hold_responses(record_id, cycle_now() + RECORD_HOLD)
    env.monitor.trace = []
    tasks = [problem_of(rng, 0x1900 + i, 1, 1, opcode=0) for i in range(48)]
    await run_batch(env, client, tasks, STALL_BUDGET)

    # open records on the ports, a response taken before an address of the same cycle
    level = most = 0
    for event in sorted(env.monitor.trace, key=lambda event: (event[0], event[1] != "b")):
        if event[2] == record_id and event[1] in ("aw", "b"):
            level += 1 if event[1] == "aw" else -1
            most = max(most, level)
    figure("QR records of one client open at once, responses held", most, f"at most {qm.RECORDS_OPEN}")
    env.check(most <= qm.RECORDS_OPEN, f"record limit: {most} records of client 0 open, at most {qm.RECORDS_OPEN} "
              f"allowed")
    env.check(most == qm.RECORDS_OPEN, f"record limit: only {most} records open, the limit was not reached")
    env.check(len(client.results) == len(tasks), "record limit: records missing")
    await finish(env, probe, clients, "record limit")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_traffic_fast_responses(dut):
    env, rng, clients, probe = await traffic(dut, 1781, 4, ring_size=32)

    # a subordinate that answers a write as early as it can, so a job's last write can complete by its job end
    env.memory.b_latency = 0
    runs = [cocotb.start_soon(run_batch(env, client, good_tasks(rng, 16, 0x1800 + 0x100 * client.index, rows=(1, 9)),
                                        STALL_BUDGET)) for client in clients]
    for run in runs:
        await run
    env.memory.b_latency = LATENCY

    env.check(all(len(c.results) == 16 for c in clients), "fast responses: records missing")
    await finish(env, probe, clients, "fast responses")


class WriteEnds:
    """Cycles in which a job's last data write completes in the cycle of its job end."""

    def __init__(self, env):
        self.env = env
        record = env.dut.u_kc_qr.u_sched.u_rec
        self.end_valid = record.job_end_valid_i
        self.end_tag = record.job_end_tag_i
        self.done_valid = record.wr_done_valid_i
        self.done = record.wr_done_i
        self.ends = 0
        self.together = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            if value_of(self.end_valid) != 1:
                continue
            self.ends += 1

            # kc_qr_wr_done_t holds the tag above the error bit
            if value_of(self.done_valid) == 1 and (value_of(self.done) or 0) >> 1 == value_of(self.end_tag):
                self.together += 1


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_traffic_next_cycle_responses(dut):
    env, rng, clients, probe = await traffic(dut, 1783, 4, ring_size=32)
    write_ends = WriteEnds(env)

    # a subordinate that answers a write in the cycle after its last handshake, so the completion can meet the job end
    env.memory.b_latency = 0
    env.memory.respond_next_cycle = True
    runs = [cocotb.start_soon(run_batch(env, client, good_tasks(rng, 16, 0x1A00 + 0x100 * client.index, rows=(1, 9)),
                                        STALL_BUDGET)) for client in clients]
    for run in runs:
        await run
    env.memory.clear_rules()

    env.log.info(f"next cycle responses: {write_ends.together} of {write_ends.ends} job ends met the completion "
                 f"of the job's last write")
    env.check(write_ends.together > 0, f"next cycle responses: none of {write_ends.ends} job ends met the "
              f"completion of the job's last write")
    env.check(all(len(c.results) == 16 for c in clients), "next cycle responses: records missing")
    await finish(env, probe, clients, "next cycle responses")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_traffic_disable_at_dispatch(dut):
    env, rng, clients, probe = await traffic(dut, 1801, 2)
    steady_memory(env)
    client = clients[0]

    async def trial(tag, offset):
        """A job posted alone and the client disabled offset cycles after its doorbell, then enabled again."""
        client.post(problem_of(rng, tag, 2, 2))
        await client.ring_doorbell()
        rung = cycle_now()
        if offset is None:
            await client.collect(STALL_BUDGET)
        else:
            await ClockCycles(dut.clk, offset)
            await client.disable()
            await client.enable()
            await client.collect(STALL_BUDGET)
        bound = [job["cycle"] for job in probe.of_client(0) if job["cycle"] >= rung]
        return bound[0] - rung if bound else None

    # the doorbell to bind latency of an idle block, then the disable swept across it
    latency = await trial(0x1800, None)
    env.check(latency is not None, "disable at dispatch: the first job was never bound")
    latency = latency or 120
    before = after = 0
    for step, offset in enumerate(range(latency - 16, latency + 3)):
        bound = await trial(0x1801 + step, offset)
        if bound is not None and bound <= offset + 2:
            before += 1
        else:
            after += 1
    env.log.info(f"disable at dispatch: bind {latency} cycles after the doorbell, "
                 f"{before} jobs bound before the disable and {after} after the enable")
    env.check(before and after, "disable at dispatch: the sweep did not cross the dispatch")

    # the same client disabled and enabled again at random times while its small jobs dispatch back to back
    run = cocotb.start_soon(run_batch(env, client, [problem_of(rng, 0x1840 + i, int(rng.integers(1, 4)),
                                                               int(rng.integers(1, 4))) for i in range(80)],
                                      STALL_BUDGET))
    disables = 0
    while not run.done():
        await ClockCycles(dut.clk, int(rng.integers(20, 200)))
        if run.done():
            break
        await client.disable()
        await client.enable()
        disables += 1
    await run
    env.log.info(f"disable at dispatch: {disables} disables while jobs dispatched")
    env.check(disables >= 10, f"disable at dispatch: only {disables} disables before the batch ended")
    await finish(env, probe, clients, "disable at dispatch")


class OpenRecords:
    """Records of one client on AW that have had no response, from the ports at every clock."""

    def __init__(self, env, client):
        self.env = env
        self.awid = 1 + client.index
        self.level = 0
        self.most = 0
        self.changes = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            level = self.level
            if value_of(dut.m_axi_awvalid) == 1 and value_of(dut.m_axi_awready) == 1:
                level += value_of(dut.m_axi_awid) == self.awid
            if value_of(dut.m_axi_bvalid) == 1 and value_of(dut.m_axi_bready) == 1:
                level -= value_of(dut.m_axi_bid) == self.awid
            if level != self.level:
                self.level = level
                self.most = max(self.most, level)
                self.changes.append((cycle_now(), level))

    def reached(self, level):
        return next((cycle for cycle, seen in self.changes if seen == level), None)

    def left(self, level, since):
        return next((cycle for cycle, seen in self.changes if cycle > since and seen != level), None)


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def test_qr_traffic_held_client(dut):
    env, rng, clients = await setup(dut, 1791, 4, 64)
    held_client, others = clients[0], clients[1:]
    records_open = OpenRecords(env, held_client)
    env.monitor.trace = []

    # client 0 fills its open records with one-element jobs and keeps its tags busy behind them
    release = cycle_now() + HELD_HOLD
    env.memory.hold_responses(1 + held_client.index, release)
    for index in range(HELD_JOBS):
        held_client.post(problem_of(rng, 0x1B00 + index, 1, 1, opcode=0))
    await held_client.ring_doorbell()
    while records_open.reached(qm.RECORDS_OPEN) is None and cycle_now() < release:
        await ClockCycles(dut.clk, 20)
    full = records_open.reached(qm.RECORDS_OPEN)
    env.check(full is not None, f"held client: only {records_open.most} records of client 0 opened in "
              f"{HELD_HOLD} cycles")
    full = full or cycle_now()

    # the other clients run whole batches while client 0 is stuck at its limit
    batches = [(client, good_tasks(rng, HELD_OTHER_JOBS, 0x1C00 + 0x100 * client.index, rows=(1, 33)))
               for client in others]
    await run_together(env, batches, HELD_HOLD + STALL_BUDGET)
    done = cycle_now()
    written = [sum(1 for event in env.monitor.trace if event[1] == "aw" and event[2] == 1 + client.index
                   and full <= event[0] < release) for client in others]
    env.log.info(f"held client: client 0 at {qm.RECORDS_OPEN} open records from cycle {full}, responses released "
                 f"at {release}, the other clients wrote {written} records meanwhile and finished at {done}")
    figure("QR cycles from one client's full record limit to the other clients' last record", done - full,
           unit="cycles")
    env.check(done < release, f"held client: the other clients finished at cycle {done}, after the release at "
              f"{release}, with {written} of {HELD_OTHER_JOBS} records each written during the hold")
    left = records_open.left(qm.RECORDS_OPEN, full)
    env.check(left is None or left >= release, f"held client: client 0 left {qm.RECORDS_OPEN} open records at "
              f"cycle {left}, before the release at {release}")
    if cycle_now() < release:
        await held_client.sync_head()
        env.check(not held_client.results, f"held client: HEAD of client 0 passed {len(held_client.results)} "
                  f"entries before the release")

    # the released client finishes its ring in order
    await held_client.collect(HELD_HOLD + STALL_BUDGET)
    env.check(records_open.most == qm.RECORDS_OPEN, f"held client: at most {records_open.most} records of client 0 "
              f"open, the limit is {qm.RECORDS_OPEN}")
    env.check(len(held_client.results) == HELD_JOBS, "held client: records of client 0 missing")
    env.check(all(len(client.results) == HELD_OTHER_JOBS for client in others), "held client: records missing")
    env.memory.clear_rules()
    env.monitor.trace = None
    await finish(env, None, clients, "held client")


class ReadStream:
    """Read data on the ports, and the cycle in which each job's rows have all arrived once."""

    def __init__(self, env):
        self.env = env
        self.bursts = {}
        self.owners = {}
        self.unread = {}
        self.scan_ends = []
        self.valid = set()
        self.stalled = set()
        cocotb.start_soon(self._run())

    def expect(self, task):
        rows = {task.address + BEAT * i for i in range(task.rows)}
        self.unread[task.address] = (rows, task.rows, task.cols)
        self.owners.update(dict.fromkeys(rows, task.address))

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            now = cycle_now()
            if value_of(dut.m_axi_arvalid) == 1 and value_of(dut.m_axi_arready) == 1:
                self.bursts[value_of(dut.m_axi_arid)] = [value_of(dut.m_axi_araddr), 0]
            if value_of(dut.m_axi_rvalid) != 1:
                continue
            self.valid.add(now)
            if value_of(dut.m_axi_rready) != 1:
                self.stalled.add(now)
                continue
            burst = self.bursts.get(value_of(dut.m_axi_rid))
            if burst is None:
                continue
            address = burst[0] + BEAT * burst[1]
            burst[1] += 1

            # only the first read of a row ends a scan
            owner = self.owners.pop(address, None)
            if owner is None:
                continue
            rows, m, n = self.unread[owner]
            rows.discard(address)
            if not rows:
                del self.unread[owner]
                self.scan_ends.append((now, m, n))

    def meetings(self):
        """Scans of 16 rows or more and n of 4 or more that ended with read data valid in every following cycle."""
        met = []
        for end, m, n in self.scan_ends:
            window = range(end + 1, end + 1 + SKID_STREAM)
            if m >= qm.ROWS_READ_ONCE and n >= 4 and all(cycle in self.valid for cycle in window):
                met.append(sum(cycle in self.stalled for cycle in window))
        return met


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def test_qr_traffic_landing_skid(dut):
    env, rng, clients = await setup(dut, 1811, 1, 32)
    client = clients[0]
    steady_memory(env)
    stream = ReadStream(env)

    # every slot starts at once, so scans of 16 to 24 rows end and move their landed rows while the other
    # scans and the second reads of a few longer jobs stream, and small delays shift the returns each round
    for round_index in range(SKID_ROUNDS):
        env.memory.interleave = bool(rng.integers(0, 2))
        tasks = []
        for index in range(int(rng.integers(12, qm.SLOTS + 1))):
            rows = int(rng.integers(33, 65)) if index % 6 == 5 else int(rng.integers(16, 25))
            task = problem_of(rng, 0x1D00 + 0x20 * round_index + index, rows, int(rng.integers(4, 7)))
            base = client.pin(task)
            env.memory.delay_reads(base, base + BEAT * rows, int(rng.integers(0, 16)))
            stream.expect(task)
            tasks.append(task)
        await run_batch(env, client, tasks, STALL_BUDGET)
        env.memory.clear_rules()
        client.next_free = client.arena_start

    met = stream.meetings()
    scans = sum(1 for _, m, n in stream.scan_ends if m >= qm.ROWS_READ_ONCE and n >= 4)
    env.log.info(f"landing skid: {len(met)} of {scans} scans ended into {SKID_STREAM} cycles of read data, "
                 f"{sum(met)} cycles of those with RREADY low, {len(stream.stalled)} such cycles and "
                 f"{len(stream.valid)} with RVALID high in the run")
    figure("QR scans ended into streaming read data", len(met), f"at least {SKID_MEETINGS}", "scans")
    figure("QR read data held by RREADY after those scan ends", sum(met), unit="cycles")
    env.check(not stream.unread, f"landing skid: rows of {len(stream.unread)} jobs never read")
    env.check(len(met) >= SKID_MEETINGS, f"landing skid: only {len(met)} scans ended into streaming read data")
    env.memory.interleave = True
    await finish(env, None, clients, "landing skid")
