import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi.axi_channels import AxiBTransaction

import kc_model as km
import kc_qr_model as qm
from kc_env import BEAT, CLOCK_NS, LATENCY, MAX_READS, cycle_now, value_of
from kc_measure import figure
from kc_qr_env import (STALL_BUDGET, Task, conclude, random_problem, records, run_batch, run_together, setup,
                       start_clients, window_of)

SLVERR = 2
DECERR = 3
HALTED = 4
LOADED_LATENCY_TARGET = 1.5


def good_tasks(rng, count, tag, rows=(1, 65), cols=(1, 9)):
    tasks = []
    for index in range(count):
        a, b = random_problem(rng, int(rng.integers(*rows)), int(rng.integers(*cols)))
        tasks.append(Task(a, b, int(rng.integers(0, 2)), tag + index))
    return tasks


def check_statuses(env, clients, expected, label):
    """Each tagged job ends with the status the stimulus was built for, as the model also says."""
    seen = {}
    for client in clients:
        for job, record in records(client):
            seen[job.desc.user_tag] = (job.status, record)
    for tag, status in expected.items():
        if tag not in seen:
            env.error(f"{label}: tag 0x{tag:04x} has no record")
            continue
        model, record = seen[tag]
        env.check(model == status, f"{label}: tag 0x{tag:04x} built for {qm.STATUS_NAMES[status]}, model says "
                  f"{qm.STATUS_NAMES[model]}")
        env.check(record["status"] == status, f"{label}: tag 0x{tag:04x} {qm.describe_record(record)}")


async def timed_job(env, client, task):
    """Cycles from the doorbell to the record's write response, or None."""
    job = client.post(task)
    address = client.ring.entry_address((client.ring.fetch - 1) % client.ring.size)
    rung = cycle_now()
    await client.ring_doorbell()
    await client.collect(STALL_BUDGET)
    awid = 1 + client.index
    done = [event[0] for event in env.monitor.trace
            if event[0] >= rung and event[1] == "b" and event[2] == awid and event[3] == address]
    env.check(done, f"tag 0x{task.tag:04x}: no record response seen")
    return (done[0] - rung if done else None), job


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr02_idle_client(dut):
    env, rng, clients = await setup(dut, 201, 4, 16)
    env.monitor.trace = []

    a, b = random_problem(rng, 32, 8)
    alone, _ = await timed_job(env, clients[3], Task(a, b, 1, tag=0x0200))

    # three clients keep every slot busy with 32 x 8 problems
    loads = []
    for client in clients[:3]:
        tasks = [Task(*random_problem(rng, 32, 8), 1, 0x1000 * (client.index + 1) + i) for i in range(40)]
        loads.append(cocotb.start_soon(run_batch(env, client, tasks, STALL_BUDGET)))
    while min(len(c.results) for c in clients[:3]) < 4:
        await ClockCycles(dut.clk, 100)

    a, b = random_problem(rng, 32, 8)
    loaded, job = await timed_job(env, clients[3], Task(a, b, 1, tag=0x0201))
    busy = [len(c.pending) for c in clients[:3]]
    env.check(min(busy) > 0, f"QR-02: the load ended before the idle client's job, pending {busy}")
    for load in loads:
        await load

    env.check(alone is not None and loaded is not None, "QR-02: a latency is missing")
    if alone and loaded:
        figure("QR-02 idle client latency alone", alone, unit="cycles")
        figure("QR-02 idle client latency under load", loaded, unit="cycles")
        figure("QR-02 loaded to alone ratio", round(loaded / alone, 2), LOADED_LATENCY_TARGET)
    env.check(len(clients[3].results) == 2, "QR-02: idle client records missing")
    conclude(env, "QR-02")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr03_slot_rebind(dut):
    env, rng, clients = await setup(dut, 301, 2, 24)
    big = [Task(*random_problem(rng, 32, 8), int(rng.integers(0, 2)), 0x3000 + i) for i in range(36)]

    # short problems whose R rows 3 to 7 stay empty, and problems with a zero column
    small = []
    expected = {}
    for index in range(48):
        tag = 0x3800 + index
        if index % 3 == 2:
            column = int(rng.integers(0, 8))
            a, b = random_problem(rng, int(rng.integers(9, 33)), 8)
            a[:, column] = 0
            problem = qm.solve_problem(a, b)
            if problem.status == qm.RANK_DEF:
                expected[tag] = qm.RANK_DEF
        else:
            a, b = random_problem(rng, 3, 8)
            expected[tag] = qm.RANK_DEF
        small.append(Task(a, b, index % 2, tag))
    await run_together(env, [(clients[0], big), (clients[1], small)])

    check_statuses(env, clients, expected, "QR-03")
    for job, record in records(clients[1]):
        if job.desc.rows == 3:
            env.check(all(v == 0 for row in job.problem.r_out[3:] for v in row), "QR-03: model returned non-zero rows")
    env.check(len(clients[0].results) == 36 and len(clients[1].results) == 48, "QR-03: records missing")
    conclude(env, "QR-03")


@cocotb.test(timeout_time=30000, timeout_unit="us")
async def test_qr04_full_load_zero_rows(dut):
    env, rng, clients = await setup(dut, 401, 4, 16)

    # read latency varies by address, in 1 KiB pieces of every window
    for client in clients:
        low, high = window_of(client.index)
        for start in range(low, high, 0x400):
            env.memory.delay_reads(start, start + 0x400, int(rng.integers(0, 400)))
    env.memory.b_jitter = 60

    batches = []
    for client in clients:
        tasks = []
        for index in range(24):
            m, n = int(rng.integers(1, 65)), int(rng.integers(1, 9))
            a, b = random_problem(rng, m, n)
            shape = index % 4
            if shape == 0:
                a[rng.random(m) < 0.5] = 0
            elif shape == 1:
                a[: m // 2] = 0
                b[: m // 4] = 0
            elif shape == 2:
                a[:] = 0
            tasks.append(Task(a, b, int(rng.integers(0, 2)), 0x4000 + 0x100 * client.index + index))
        batches.append((client, tasks))
    await run_together(env, batches)
    env.memory.clear_rules()
    env.check(all(len(c.results) == 24 for c in clients), "QR-04: records missing")
    conclude(env, "QR-04")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_read_errors(dut):
    env, rng, clients = await setup(dut, 501, 3, 24)

    # (rows, cols, failing row, earlier reads of it that pass, response)
    cases = [
        (40, 6, 25, 1, SLVERR),
        (64, 8, 63, 1, DECERR),
        (17, 3, 16, 1, SLVERR),
        (33, 8, 20, 1, SLVERR),
        (10, 4, 4, 0, SLVERR),
        (16, 8, 15, 0, DECERR),
        (30, 5, 2, 0, DECERR),
        (30, 5, 20, 0, SLVERR),
        (1, 1, 0, 0, SLVERR),
    ]
    tasks = []
    expected = {}
    rules = []
    for index, (m, n, row, skip, response) in enumerate(cases):
        tasks += good_tasks(rng, 1, 0x5000 + 0x10 * index, rows=(17, 49))
        a, b = random_problem(rng, m, n)
        task = Task(a, b, index % 2, 0x5008 + 0x10 * index, read_error=True)
        base = clients[0].pin(task)
        clients[0].pin(tasks[-1])
        rules.append(env.memory.fail_reads(base + BEAT * row, base + BEAT * (row + 1), response, False, 1, skip))
        expected[task.tag] = qm.READ_ERR
        tasks.append(task)
    others = [(client, good_tasks(rng, 16, 0x5800 + 0x100 * client.index, rows=(9, 65))) for client in clients[1:]]
    await run_together(env, [(clients[0], tasks)] + others)

    check_statuses(env, clients, expected, "read errors")
    missed = [hex(rule["start"]) for rule in rules if not rule["hits"]]
    env.check(not missed, f"read errors: rows {missed} were never read as often as planned")
    env.memory.clear_rules()
    env.check(all(len(c.results) == 16 for c in clients[1:]), "read errors: other clients' records missing")
    conclude(env, "read errors")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_write_errors(dut):
    env, rng, clients = await setup(dut, 601, 2, 24)

    # (rows, cols, opcode, beat that fails: R row or "x", response)
    cases = [(20, 5, 0, 0, SLVERR), (40, 8, 1, 7, DECERR), (9, 3, 1, "x", SLVERR), (64, 1, 1, "x", DECERR),
             (3, 6, 0, 4, SLVERR), (2, 5, 1, 1, SLVERR)]
    tasks = []
    expected = {}
    for index, (m, n, opcode, beat, response) in enumerate(cases):
        tasks += good_tasks(rng, 2, 0x6000 + 0x10 * index)
        a, b = random_problem(rng, m, n)
        task = Task(a, b, opcode, 0x6008 + 0x10 * index, write_error=True)
        base = clients[0].pin(task)
        for other in tasks[-2:]:
            clients[0].pin(other)
        address = base + BEAT * (m + n) if beat == "x" else base + BEAT * (m + beat)
        env.memory.fail_writes(address, address + BEAT, response, awid=0, count=1)
        expected[task.tag] = qm.WRITE_ERR
        tasks.append(task)
    other = good_tasks(rng, 16, 0x6800)
    await run_together(env, [(clients[0], tasks), (clients[1], other)])

    check_statuses(env, clients, expected, "write errors")
    env.memory.clear_rules()
    env.check(len(clients[1].results) == 16, "write errors: other client's records missing")
    conclude(env, "write errors")


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_qr_bad_descriptors(dut):
    env, rng, clients = await setup(dut, 701, 2, 32)
    base, limit = window_of(0)
    elsewhere = window_of(2)[0] + 0x8000
    clients[0].arena_end = limit - 0x400

    def task(tag, m=6, n=4, opcode=1, **changes):
        return Task(*random_problem(rng, m, n), opcode, tag, changes=changes, junk=qm.random_junk(rng))

    bad = [
        task(0x7001, opcode=2),
        task(0x7002, opcode=15),
        task(0x7003, rows=0),
        task(0x7004, m=64, rows=65),
        task(0x7005, rows=127),
        task(0x7006, cols=0),
        task(0x7007, n=8, cols=9),
        task(0x7008, cols=15),
        task(0x7009, a_addr=base + 0x1002),
        task(0x700A, a_addr=base + 0x1010),
        task(0x700B, r_addr=base + 0x1004),
        task(0x700C, x_addr=base + 0x1008),
        task(0x700D, opcode=0, rows=65, a_addr=base + 0x1001),
    ]
    windows = [
        task(0x7011, m=4, a_addr=base - BEAT * 4),
        task(0x7012, m=4, a_addr=base - BEAT),
        task(0x7013, m=8, a_addr=limit - BEAT * 7),
        task(0x7014, n=5, r_addr=limit - BEAT * 4),
        task(0x7015, x_addr=limit),
        task(0x7016, m=64, a_addr=0xFFFF_FFE0),
        task(0x7017, r_addr=0xFFFF_FFE0),
        task(0x7018, x_addr=0xFFFF_FFE0),
        task(0x7019, a_addr=elsewhere),
        task(0x701A, r_addr=elsewhere),
        task(0x701B, opcode=0, x_addr=0x1F, a_addr=elsewhere),
    ]

    # ignored fields, and ranges that end exactly at the limit
    good = [
        task(0x7021, opcode=0, x_addr=0xFFFF_FFE3),
        task(0x7022, opcode=0, x_addr=elsewhere),
        task(0x7023, m=5, n=3, opcode=1),
    ]
    edge = Task(*random_problem(rng, 7, 4), 1, 0x7024, address=limit - BEAT * (7 + 4 + 1))
    expected = {t.tag: qm.BAD_DESC for t in bad}
    expected.update({t.tag: qm.WINDOW_ERR for t in windows})
    for t in good + [edge]:
        expected[t.tag] = qm.solve_problem(t.a, t.b, t.opcode).status

    # one good problem between every pair of bad ones
    tasks = []
    for index, t in enumerate(bad + windows + good):
        tasks += [t, task(0x7100 + index, m=int(rng.integers(1, 40)), n=int(rng.integers(1, 9)),
                          opcode=int(rng.integers(0, 2)))]
    tasks.append(edge)
    await run_together(env, [(clients[0], tasks), (clients[1], good_tasks(rng, 12, 0x7800))])

    check_statuses(env, clients, expected, "bad descriptors")
    env.check(len(clients[0].results) == len(tasks), "bad descriptors: records missing")
    conclude(env, "bad descriptors")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_disable_and_drain(dut):
    env, rng, clients = await setup(dut, 801, 3, 24)
    await env.client_write(0, km.IRQ_ENABLE, km.IRQ_DRAINED)

    # more jobs than there are slots, so that some wait at the disable
    client = clients[0]
    for task in good_tasks(rng, 23, 0x8000, rows=(17, 65)):
        client.post(task)
    await client.ring_doorbell()
    others = [cocotb.start_soon(run_batch(env, c, good_tasks(rng, 20, 0x8800 + 0x100 * c.index), STALL_BUDGET))
              for c in clients[1:]]
    await client.collect(STALL_BUDGET, keep=len(client.pending) - 3)

    # drain with work left, with no bound on the time because none is specified for this block
    await env.client_write(0, km.CTRL, 0)
    disabled = cycle_now()
    if await env.wait_drained(0, STALL_BUDGET):
        env.model.became_drained(0)
        figure("QR drain time with 23 jobs posted", cycle_now() - disabled, unit="cycles")
    head = await client.sync_head()
    await ClockCycles(dut.clk, 2000)
    env.check(await client.sync_head() == head and client.pending, f"HEAD moved from {head} while drained")
    env.check(value_of(dut.irq) == 1, "irq_o[0] low after the drain with DRAINED enabled")
    for address in (km.client_address(0, km.STATUS), km.client_address(0, km.IRQ_STATUS)):
        await env.read_reg(address, label="drained: ")

    await client.enable()
    await client.collect(STALL_BUDGET)
    for run in others:
        await run
    env.check(len(client.results) == 23, f"disable: {len(client.results)} records of 23")
    conclude(env, "disable and drain")


async def halt_and_resume(env, client, tasks, cause, fail_index, label):
    """Run tasks until the client halts, compare its registers, enable it again and finish the ring."""
    c = client.index
    for task in tasks:
        client.post(task)
    await client.ring_doorbell()
    start = cycle_now()
    while not await env.client_read(c, km.STATUS, check=False) & HALTED:
        if cycle_now() - start > STALL_BUDGET:
            env.error(f"{label}: client {c} did not halt")
            return
        await ClockCycles(env.dut.clk, 20)
    env.model.halt(c, cause, fail_index())
    if await env.wait_drained(c, STALL_BUDGET):
        env.model.became_drained(c)
    head = await client.sync_head()
    env.log.info(f"{label}: client {c} halted and drained at HEAD {head}, {len(client.pending)} entries left")
    for _, address, _, job in client.pending:
        env.check(env.untouched(address, address + BEAT), f"{label}: entry at 0x{address:08x} overwritten")
    for offset in km.CLIENT_REGISTERS.values():
        await env.read_reg(km.client_address(c, offset), label=f"{label} halted: ")
    env.check(value_of(env.dut.irq) >> c & 1, f"{label}: irq_o[{c}] low after the halt")

    await env.client_write(c, km.IRQ_STATUS, km.IRQ_DONE | km.IRQ_ERROR | km.IRQ_DRAINED)
    await client.enable()
    await client.collect(STALL_BUDGET)
    env.check(not client.pending, f"{label}: {len(client.pending)} records missing after the restart")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_halts(dut):
    env, rng, clients = await setup(dut, 901, 3, 24)
    for c in (1, 2):
        await env.client_write(c, km.IRQ_ENABLE, km.IRQ_ERROR)

    # a failed record write halts client 1, a failed descriptor read halts client 2
    record = clients[1].ring.entry_address(5)
    env.memory.fail_writes(record, record + BEAT, DECERR, awid=2, count=1)
    entry = clients[2].ring.entry_address(10)
    fetch = env.memory.fail_reads(entry, entry + BEAT, SLVERR)

    def first_of_failed_read():
        env.check(len(fetch["hits"]) == 1, f"descriptor read failed {len(fetch['hits'])} times")
        return (fetch["hits"][0] - clients[2].ring.base) // BEAT if fetch["hits"] else 0

    background = cocotb.start_soon(run_batch(env, clients[0], good_tasks(rng, 30, 0x9000), STALL_BUDGET))
    halts = [
        cocotb.start_soon(halt_and_resume(env, clients[1], good_tasks(rng, 20, 0x9100), km.HALT_RECORD_WRITE,
                                          lambda: 5, "record error")),
        cocotb.start_soon(halt_and_resume(env, clients[2], good_tasks(rng, 20, 0x9200), km.HALT_DESC_READ,
                                          first_of_failed_read, "descriptor error")),
    ]
    for run in halts + [background]:
        await run
    env.memory.clear_rules()
    env.check(all(len(c.results) == 20 for c in clients[1:]), "halts: records missing")
    conclude(env, "halts")


def mixed_task(rng, tag, window):
    """One random problem of a random kind, or a bad descriptor."""
    m, n = int(rng.integers(1, 65)), int(rng.integers(1, 9))
    a, b = random_problem(rng, m, n)
    kind = int(rng.integers(0, 10))
    changes = {}
    if kind == 0:
        a[rng.random(m) < 0.3] = 0
    elif kind == 1:
        a[:, rng.integers(0, n)] = 0
    elif kind == 2:
        a = np.where(rng.random((m, n)) < 0.5, -32768, 32767)
    elif kind == 3:
        a, b = rng.integers(-9, 10, (m, n)), rng.integers(-9, 10, m)
    elif kind == 4:
        changes = {"rows": int(rng.choice([0, 65, 100]))}
    elif kind == 5:
        changes = {"r_addr": window[1] - BEAT * int(rng.integers(0, n))}
    junk = qm.random_junk(rng) if rng.random() < 0.3 else None
    return Task(a, b, int(rng.integers(0, 2)), tag, changes=changes, junk=junk)


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def test_qr_random_mix(dut):
    env, rng, clients = await setup(dut, 1001, 4, 16)
    for client in clients:
        client.epsilon = int(rng.integers(0, 9))
        await env.client_write(client.index, km.EPSILON, client.epsilon)
        await env.client_write(client.index, km.WEIGHT, int(rng.integers(1, 16)), privileged=True)
    for low in range(window_of(0)[0], window_of(3)[1], 0x800):
        env.memory.delay_reads(low, low + 0x800, int(rng.integers(0, 300)))
    env.memory.b_jitter = 40

    batches = [(c, [mixed_task(rng, 0xA000 + 0x100 * c.index + i, window_of(c.index)) for i in range(40)])
               for c in clients]
    await run_together(env, batches)
    env.memory.clear_rules()
    statuses = sorted({job.status for c in clients for job, _ in c.results})
    env.log.info(f"random mix: statuses {[qm.STATUS_NAMES[s] for s in statuses]}")
    env.check(all(len(c.results) == 40 for c in clients), "random mix: records missing")
    conclude(env, "random mix")


def held(hold, seed, busy=0.3):
    """Random backpressure, and a stall for as long as hold["on"] is set."""
    rng = random.Random(seed)
    while True:
        yield hold["on"] or rng.random() < busy


async def stall_after(env, rule, hold, cycles):
    """Hold the channel from the first hit of rule for the given cycles."""
    while not rule["hits"]:
        await RisingEdge(env.dut.clk)
    hold["on"] = True
    await ClockCycles(env.dut.clk, cycles)
    hold["on"] = False


@cocotb.test(timeout_time=30000, timeout_unit="us")
async def test_qr_read_error_timing(dut):
    env, rng, clients = await setup(dut, 1901, 4, 24)
    victim = clients[0]
    expected = {}
    rules = []

    def failing(tag, m, n, row, skip, whole=False, response=SLVERR):
        a, b = random_problem(rng, m, n)
        task = Task(a, b, int(rng.integers(0, 2)), tag, read_error=True)
        base = victim.pin(task)
        rules.append(env.memory.fail_reads(base + BEAT * row, base + BEAT * (row + 1), response, whole, 1, skip))
        expected[tag] = qm.READ_ERR
        return task, base

    # the first burst fails while AR is stalled, so the next burst of the job waits behind the address register
    hold = {"on": False}
    env.memory.ar.set_pause_generator(held(hold, 1901 * 16 + 3))
    for index in range(4):
        task, _ = failing(0x1900 + index, 64, 8, index, 0, whole=index % 2 == 0)
        stall = cocotb.start_soon(stall_after(env, rules[-1], hold, 250 + 40 * index))
        await run_batch(env, victim, [task], STALL_BUDGET)
        await stall

    # the rest of a failed job's rows come back long after its error
    for index in range(4):
        task, base = failing(0x1910 + index, 64, 8, 2 * index, 0)
        env.memory.delay_reads(base + BEAT * 8, base + BEAT * 64, 600 + 400 * index)
        await run_batch(env, victim, [task], STALL_BUDGET)
    env.memory.clear_rules()
    victim.next_free = victim.arena_start

    # a job alone fails in the second read of a late row while its earlier rows rotate
    for index in range(6):
        task, _ = failing(0x1918 + index, 64, 8, int(rng.integers(24, 64)), 1, whole=index % 2 == 1)
        await run_batch(env, victim, [task], STALL_BUDGET)
    victim.next_free = victim.arena_start

    # errors in the second read of rows that rotate while three other clients keep the slots busy
    tasks = []
    for index in range(12):
        tasks.append(failing(0x1920 + index, 64, 8, int(rng.integers(17, 64)), 1)[0])
        tasks += good_tasks(rng, 1, 0x1940 + index, rows=(17, 49))
        victim.pin(tasks[-1])
    others = [(client, good_tasks(rng, 16, 0x1A00 + 0x100 * client.index, rows=(9, 65))) for client in clients[1:]]
    await run_together(env, [(victim, tasks)] + others)
    env.memory.clear_rules()
    victim.next_free = victim.arena_start

    # one-row jobs of every client whose only read fails, among one-row jobs that end at the same rate
    batches = []
    for client in clients:
        tasks = []
        for index in range(20):
            a, b = random_problem(rng, 1, int(rng.integers(1, 9)))
            task = Task(a, b, int(rng.integers(0, 2)), 0x2000 + 0x100 * client.index + index)
            base = client.pin(task)
            if index % 3 == 1:
                task.read_error = True
                rules.append(env.memory.fail_reads(base, base + BEAT, DECERR))
                expected[task.tag] = qm.READ_ERR
            tasks.append(task)
        batches.append((client, tasks))
    await run_together(env, batches)
    env.memory.clear_rules()

    check_statuses(env, clients, expected, "read error timing")
    missed = [hex(rule["start"]) for rule in rules if not rule["hits"]]
    env.check(not missed, f"read error timing: rows {missed} were never read as often as planned")
    env.check(all(len(c.results) == 36 for c in clients[1:]), "read error timing: other clients' records missing")
    conclude(env, "read error timing")


STOP_QUEUED = 16
STOP_ENTRIES = 10
STOP_DISABLE_GAPS = (0, 1, 2, 3, 5, 8, 12, 16, 24)
STOP_HALT_GAPS = (0, 1, 2, 3, 5, 8, 12, 16, 23)
FAST_READ = 3
SLOW_READ = 250
YOUNG_FETCH = 40
DRAIN_ALLOWANCE = 8
HALT_STATUS = 0x24
HELD_FOREVER = 10**9
RUN_CYCLES = 150000


class StopProbe:
    """AR requests from the edge at which ARVALID is first sampled high, completed APB writes and irq_o rises."""

    def __init__(self, env):
        self.env = env
        self.rises = []
        self.writes = []
        self.irq_rises = []
        self.presented = None
        self.irq = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if value_of(dut.rst_ni) != 1:
                self.presented = None
                self.irq = 0
                continue
            now = cycle_now()
            if value_of(dut.m_axi_arvalid) == 1:
                if self.presented is None:
                    self.presented = (now, value_of(dut.m_axi_arid), value_of(dut.m_axi_araddr),
                                      value_of(dut.m_axi_arlen))
                    self.rises.append(self.presented)
                if value_of(dut.m_axi_arready) == 1:
                    self.presented = None
            if all(value_of(s) == 1 for s in (dut.s_apb_psel, dut.s_apb_penable, dut.s_apb_pready, dut.s_apb_pwrite)):
                self.writes.append((now, value_of(dut.s_apb_paddr), value_of(dut.s_apb_pwdata)))
            irq = value_of(dut.irq) or 0
            for c in range(km.NUM_CLIENTS):
                if irq >> c & 1 and not self.irq >> c & 1:
                    self.irq_rises.append((now, c))
            self.irq = irq

    def write_edge(self, client, offset, data, since):
        address = km.client_address(client, offset)
        return next((edge for edge, a, d in self.writes if edge >= since and a == address and d == data), None)


async def cycle_watchdog(env, cycles, label):
    await ClockCycles(env.dut.clk, cycles)
    env.error(f"{label}: not finished after {cycles} cycles")
    env.finish()


def shape_memory(env):
    """Client 0's reads answered after FAST_READ cycles, the other clients' after SLOW_READ, write responses at once."""
    memory = env.memory
    memory.clear_rules()
    memory.b_latency = 0
    memory.b.clear_pause_generator()
    memory.b.pause = False

    # the delays add to the memory's own latency
    for c in range(km.NUM_CLIENTS):
        low, high = window_of(c)
        memory.delay_reads(low, high, (FAST_READ if c == 0 else SLOW_READ) - LATENCY)


async def keep_queued(env, client, rng, state):
    """Keep STOP_QUEUED 32 x 8 factor jobs posted, topping up as records return, and stay off APB while quiet."""
    rung = client.tail
    while state["feed"]:
        if not state["quiet"]:
            await client.sync_head()
            while len(client.pending) < STOP_QUEUED:
                tag = 0x1000 * client.index + (len(client.results) + len(client.pending)) % 0x1000
                client.post(Task(*random_problem(rng, 32, 8), 0, tag))
        if client.tail != rung and not state["quiet"]:
            rung = client.tail
            await client.ring_doorbell()
        await ClockCycles(env.dut.clk, 50)
    if client.tail != rung:
        await client.ring_doorbell()


async def busy_moment(env, probe, clients, limit):
    """Wait until every read ID is outstanding and one holds another client's descriptor read that rose lately."""
    rings = [env.record_ranges[client.index] for client in clients[1:]]
    start = cycle_now()
    while cycle_now() - start < limit:
        await RisingEdge(env.dut.clk)
        reads = env.monitor.reads
        if len(reads) < MAX_READS:
            continue
        now = cycle_now()
        for edge, arid, address, _ in reversed(probe.rises[-64:]):
            if now - edge > YOUNG_FETCH:
                break
            if reads.get(arid) == address and any(low <= address < high for low, high in rings):
                return edge
    return None


async def writes_apart(env, first, second, gap):
    """Two APB writes with gap idle cycles between them, so the second completes gap + 2 edges after the first."""
    regs = env.regs
    expected = [env.model.write(address, data) for address, data in (first, second)]
    async with regs.lock:
        regs.host.write_nowait(*first, strb=0xF, prot=0)
        if gap == 0:
            regs.host.write_nowait(*second, strb=0xF, prot=0)
        errors = [(await regs.completions.get())[0]]
        if gap:
            # queued between edges, so the host starts it at the next edge whichever coroutine wakes first
            if gap > 1:
                await ClockCycles(env.dut.clk, gap - 1)
            await Timer(CLOCK_NS / 3, "ns")
            regs.host.write_nowait(*second, strb=0xF, prot=0)
        errors.append((await regs.completions.get())[0])
        await regs.host.wait()
    for (address, data), error, want in zip((first, second), errors, expected):
        env.check(bool(error) == want, f"apb write 0x{address:03x} = 0x{data:x}: pslverr {error}, expected {int(want)}")


async def write_and_fail_record(env, write, gap, awid):
    """An APB write, and the held record response of awid answered with SLVERR gap cycles after the write starts."""
    regs = env.regs
    expected = env.model.write(*write)
    async with regs.lock:
        regs.host.write_nowait(*write, strb=0xF, prot=0)
        if gap:
            await ClockCycles(env.dut.clk, gap)
        await env.memory.b.send(AxiBTransaction(bid=awid, bresp=SLVERR))
        error, _ = await regs.completions.get()
        await regs.host.wait()
    env.check(bool(error) == expected, f"apb write 0x{write[0]:03x} = 0x{write[1]:x}: pslverr {error}, "
              f"expected {int(expected)}")


async def wait_for(env, condition, limit):
    start = cycle_now()
    while not condition():
        if cycle_now() - start > limit:
            return False
        await RisingEdge(env.dut.clk)
    return True


async def stop_with_fetch_waiting(env, rng, clients, probe, halt, gap, label):
    """One run of the scenario, and whether client 0's descriptor read was still waiting at the stop."""
    dut = env.dut
    client = clients[0]
    ring_low, ring_high = env.record_ranges[0]
    window_low, window_high = window_of(0)
    env.monitor.trace = []
    trace = env.monitor.trace
    shape_memory(env)
    state = {"feed": True, "quiet": False}
    feeders = [cocotb.start_soon(keep_queued(env, other, rng, state)) for other in clients[1:]]
    await env.client_write(0, km.IRQ_STATUS, km.IRQ_DONE | km.IRQ_ERROR | km.IRQ_DRAINED)
    await env.client_write(0, km.IRQ_ENABLE, km.IRQ_DRAINED)

    # entry 0 runs to its record, whose response the halt run holds and later answers itself
    first = client.ring.entry_address(0)
    if halt:
        held = env.memory.fail_writes(first, first + BEAT, SLVERR, awid=1, count=1)
        env.memory.hold_responses(1, HELD_FOREVER)
    client.post(Task(*random_problem(rng, 4, 2), 0, 0x0C00))
    await client.ring_doorbell()
    if halt:
        env.check(await wait_for(env, lambda: held["hits"], STALL_BUDGET), f"{label}: record of entry 0 not written")
        env.memory.b_holds.pop(1)
    else:
        await client.collect(STALL_BUDGET)

    jobs = [client.post(Task(*random_problem(rng, 4, 2), int(rng.integers(0, 2)), 0x0C01 + i))
            for i in range(STOP_ENTRIES)]
    busy = await busy_moment(env, probe, clients, STALL_BUDGET)
    env.check(busy is not None, f"{label}: every read ID never held with another client's descriptor read")

    # TAIL and the stop, with the feeders off APB until the drain
    state["quiet"] = True
    since = cycle_now()
    if halt:
        await write_and_fail_record(env, (km.client_address(0, km.TAIL), client.tail), gap, 1)
        answered = await wait_for(env, lambda: any(e[1] == "b" and e[2] == 1 and e[0] >= since for e in trace),
                                  STALL_BUDGET)
        env.check(answered, f"{label}: the failing record response never taken")
        response = next((e[0] for e in trace if e[1] == "b" and e[2] == 1 and e[0] >= since), since)
        stop = response + 1
        env.model.halt(0, km.HALT_RECORD_WRITE, 0)
    else:
        await writes_apart(env, (km.client_address(0, km.TAIL), client.tail), (km.client_address(0, km.CTRL), 0),
                           gap)
        stop = probe.write_edge(0, km.CTRL, 0, since)
    tail = probe.write_edge(0, km.TAIL, client.tail, since)
    env.check(tail is not None and stop is not None, f"{label}: TAIL or CTRL write not seen on APB")
    if tail is None or stop is None:
        return False

    # STATUS from the stop until DRAINED
    polls = []
    while not polls or not polls[-1][1] & 2:
        if cycle_now() - stop > STALL_BUDGET:
            env.error(f"{label}: client 0 not drained {STALL_BUDGET} cycles after the stop")
            break
        status = await env.client_read(0, km.STATUS, check=False)
        polls.append((cycle_now(), status))
    if polls[-1][1] & 2:
        env.model.became_drained(0)
    state["quiet"] = False

    # a read that waited at the stop would rise within the other clients' latency
    await ClockCycles(dut.clk, 2 * SLOW_READ)
    await client.sync_head()
    for offset in km.CLIENT_REGISTERS.values():
        await env.read_reg(km.client_address(0, offset), label=f"{label} drained: ")

    # descriptor reads of client 0 after the TAIL write, up to now
    fetches = [rise for rise in probe.rises if ring_low <= rise[2] < ring_high and rise[0] > tail]
    for edge, arid, address, length in fetches:
        if edge >= stop + 2:
            env.error(f"{label}: descriptor read 0x{address:08x} len {length} of client 0 rose on AR at edge "
                      f"{edge}, {edge - stop} cycles after the stop edge {stop} (TAIL at edge {tail})")
    early = [rise for rise in fetches if rise[0] <= stop + 1]

    # an early read must complete, and only entries whose beats all came before the stop may run
    kept = set()
    for edge, arid, address, length in early:
        done = next((e[0] for e in trace if e[1] == "r" and e[2] == arid and e[3] == address and e[0] > edge), None)
        env.check(done is not None, f"{label}: descriptor read 0x{address:08x} of client 0 from edge {edge} "
                  f"never completed")
        if done is not None and done < stop:
            kept.update(range((address - ring_low) // BEAT, (address - ring_low) // BEAT + length + 1))

    # DRAINED once every record response and every read allowed to rise are in, a late read does not count
    allowed = {(arid, address) for _, arid, address, _ in early}
    ends = [e[0] for e in trace if e[1] == "b" and e[2] == 1]
    for edge, kind, arid, address, *_ in trace:
        if kind != "r" or address is None or not window_low <= address < window_high:
            continue
        if edge < tail or not ring_low <= address < ring_high or (arid, address) in allowed:
            ends.append(edge)
    ready = max([stop] + ends)
    rise = next((edge for edge, c in probe.irq_rises if c == 0 and edge > stop), None)
    if rise is None:
        env.error(f"{label}: irq_o[0] never rose for DRAINED after the stop edge {stop}")
    elif not ready < rise <= ready + DRAIN_ALLOWANCE:
        env.error(f"{label}: DRAINED on irq_o[0] at edge {rise}, client 0 had nothing outstanding from edge "
                  f"{ready} (stop edge {stop})")
    base = HALT_STATUS if halt else 0
    wrong = [(edge, status) for edge, status in polls if status & ~2 != base]
    soon = [edge for edge, status in polls if status & 2 and edge <= ready]
    late = [edge for edge, status in polls if not status & 2 and edge >= ready + DRAIN_ALLOWANCE]
    if wrong:
        env.error(f"{label}: STATUS 0x{wrong[0][1]:02x} at edge {wrong[0][0]} after the stop edge {stop}, "
                  f"expected 0x{base:02x} with or without DRAINED")
    if soon:
        env.error(f"{label}: STATUS DRAINED at edge {soon[0]} while client 0 had work until edge {ready}")
    if late:
        env.error(f"{label}: STATUS without DRAINED in {len(late)} reads from edge {late[0]} to {late[-1]}, "
                  f"client 0 had nothing outstanding from edge {ready} (stop edge {stop})")

    await env.client_write(0, km.IRQ_STATUS, km.IRQ_DONE | km.IRQ_ERROR | km.IRQ_DRAINED)
    since = cycle_now()
    await client.enable()
    enabled = probe.write_edge(0, km.CTRL, 1, since)
    if enabled is None:
        env.error(f"{label}: the enable write not seen on APB")
        return False

    # none of the new entries ran before the enable unless its descriptor beats came before the stop
    ran = set()
    for index, job in enumerate(jobs, 1):
        rows = (job.desc.a_addr, job.desc.a_addr + BEAT * job.desc.rows)
        record = client.ring.entry_address(index)
        reads = [r[0] for r in probe.rises if tail < r[0] < enabled and rows[0] <= r[2] < rows[1]]
        writes = [e[0] for e in trace if e[1] == "aw" and e[2] == 1 and e[3] == record and tail < e[0] < enabled]
        if reads or writes:
            ran.add(index)
            if index not in kept:
                env.error(f"{label}: entry {index} ran before the enable, row reads at edges {reads[:2]}, "
                          f"record at edges {writes[:1]} (stop edge {stop})")
    restart = 1
    while restart in ran:
        restart += 1

    # fetching restarts at the first entry that was not dispatched
    def refetch():
        return next((r for r in probe.rises if r[0] > enabled and ring_low <= r[2] < ring_high), None)

    env.check(await wait_for(env, lambda: refetch() is not None, STALL_BUDGET),
              f"{label}: no descriptor read of client 0 after the enable")
    again = refetch()
    if again is not None:
        env.check(again[2] == client.ring.entry_address(restart), f"{label}: the first descriptor read after the "
                  f"enable is at 0x{again[2]:08x}, expected entry {restart} at 0x{client.ring.entry_address(restart):08x}")
    await client.collect(STALL_BUDGET)
    env.check(len(client.results) == 1 + STOP_ENTRIES, f"{label}: client 0 has {len(client.results)} records of "
              f"{1 + STOP_ENTRIES}")

    state["feed"] = False
    for feeder in feeders:
        await feeder
    for other in clients[1:]:
        await other.collect(STALL_BUDGET)
    caught = not early
    waited = "held at the stop" if caught else f"rose at edge {early[0][0]}"
    env.log.info(f"{label}: TAIL at edge {tail}, stop at edge {stop} ({stop - tail} cycles later), "
                 f"other client's descriptor read from edge {busy}, client 0 fetch {waited}, "
                 f"DRAINED on irq_o at edge {rise}, {None if rise is None else rise - ready} cycles after the "
                 f"last end, refetch from entry {restart}, {sum(len(c.results) for c in clients[1:])} other records")
    env.monitor.trace = None
    return caught


async def fetch_waiting_sweep(dut, seed, halt, gaps, label):
    env, rng, clients = await setup(dut, seed, 4, 64)
    probe = StopProbe(env)
    caught = []
    for index, gap in enumerate(gaps):
        if index:
            await env.reset()
            clients = await start_clients(env, 4, 64)
        run = f"{label} gap {gap}"
        watchdog = cocotb.start_soon(cycle_watchdog(env, RUN_CYCLES, run))
        caught.append(await stop_with_fetch_waiting(env, rng, clients, probe, halt, gap, run))
        watchdog.cancel()
        env.check_memory(run)
    missed = [gap for gap, held in zip(gaps, caught) if not held]
    env.check(not missed, f"{label}: client 0's descriptor read was not waiting at the stop for gaps {missed}")
    conclude(env, label)


@cocotb.test()
async def test_qr_disable_with_fetch_waiting(dut):
    await fetch_waiting_sweep(dut, 2101, False, STOP_DISABLE_GAPS, "disable with fetch waiting")


@cocotb.test()
async def test_qr_halt_with_fetch_waiting(dut):
    await fetch_waiting_sweep(dut, 2201, True, STOP_HALT_GAPS, "halt with fetch waiting")
