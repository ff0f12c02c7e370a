import cocotb
import numpy as np

import kc_model as km
import kc_qr_model as qm
from kc_env import MEM_BASE, MEM_SIZE
from kc_qr_env import (STALL_BUDGET, QrClient, Task, compare_registers, conclude, random_problem, records,
                       register_map, reset_in_traffic, returned_r, run_batch, run_together, setup, start_clients,
                       start_env)

ROW_SWEEP = (8, 9, 16, 17, 63, 64)


def expect_status(env, client, expected, label):
    """Stimulus sanity: the model and the record agree on the status the test was built for."""
    for job, record in records(client):
        want = expected.get(job.desc.user_tag)
        if want is None:
            continue
        status, column = want
        env.check(
            record["status"] == status and (status != qm.RANK_DEF or record["fail_col"] == column),
            f"{label} tag 0x{job.desc.user_tag:04x}: {qm.describe_record(record)}, built for "
            f"{qm.STATUS_NAMES[status]} at column {column}",
        )


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_qr_id_and_config(dut):
    env = await start_env(dut, 101)
    id_value = await env.read_reg(km.REG_ID, label="ID: ")
    config = await env.read_reg(km.REG_CONFIG, label="CONFIG: ")
    env.check(id_value == qm.ID_VALUE, f"ID 0x{id_value:08x}")
    fields = [config >> shift & 0xFF for shift in (0, 8, 16, 24)]
    expected = [qm.SLOTS, qm.LANES, qm.JOB_TAGS, km.NUM_CLIENTS]
    env.check(fields == expected, f"CONFIG fields slots, lanes, tags, clients = {fields}, expected {expected}")
    await compare_registers(env, "reset: ")

    # refused writes leave the read-only words alone
    for address in (km.REG_ID, km.REG_CONFIG, km.REG_INSTANCE):
        await env.write_reg(address, 0xFFFFFFFF, privileged=True)
    for client in range(km.NUM_CLIENTS):
        await env.client_write(client, km.EPSILON, 0xABCD0000 | (0x1111 * (client + 1)))
        await env.client_write(client, km.WEIGHT, 3 + client, privileged=True)
        await env.client_write(client, km.WEIGHT, 9)
    await compare_registers(env, "after writes: ")
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_qr_register_access(dut):
    env = await start_env(dut, 105)
    rng = env.rng
    addresses = register_map() + [0x010, 0x0FC, 0x134, 0x13C, 0x1FC, 0x200, 0xFFC]

    # random accesses with every strobe and privilege, but never an enable, which would start fetching
    for _ in range(400):
        address = int(rng.choice(addresses))
        privileged = bool(rng.integers(0, 2))
        if rng.random() < 0.5:
            await env.read_reg(address, privileged, label="random access: ")
            continue
        value = int(rng.integers(0, 1 << 32))
        if address % 0x40 == km.CTRL and address >= km.CLIENT_BASE:
            value &= ~1
        elif address % 0x40 == km.RING_SIZE and rng.random() < 0.5:
            value = int(rng.integers(0, 4100))
        elif address % 0x40 in (km.TAIL, km.WEIGHT) and rng.random() < 0.5:
            value = int(rng.integers(0, 20))
        strobe = 0xF if rng.random() < 0.8 else int(rng.integers(0, 16))
        await env.write_reg(address, value, strobe, privileged)
    await compare_registers(env, "after random access: ")
    env.finish()


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def test_qr_sizes(dut):
    env, rng, (client,) = await setup(dut, 111, 1, 24)
    tasks = []
    for n in range(1, qm.MAX_COLS + 1):
        rows = sorted({max(n - 1, 1), n, *ROW_SWEEP})
        for m in rows:
            for opcode in (0, 1):
                a, b = random_problem(rng, m, n)
                junk = qm.random_junk(rng) if len(tasks) % 3 == 0 else None
                tasks.append(Task(a, b, opcode, tag=0x1000 + 0x100 * n + 2 * m + opcode, junk=junk))
    await run_batch(env, client, tasks, STALL_BUDGET)
    env.check(len(client.results) == len(tasks), f"{len(client.results)} records for {len(tasks)} jobs")
    short = [(job, record) for job, record in records(client) if job.desc.rows < job.desc.cols]
    env.check(short and all(record["status"] == qm.RANK_DEF for _, record in short), "m < n must end RANK_DEF")
    conclude(env, "sizes")


def special_problems(rng):
    """Named problems with zeros, extremes and tiny or full-scale values."""
    problems = []

    def add(name, a, b):
        problems.append((name, np.asarray(a, dtype=np.int64), np.asarray(b, dtype=np.int64)))

    a, b = random_problem(rng, 20, 6, 3000)
    a[rng.random(a.shape) < 0.4] = 0
    add("zero elements", a, b)

    a = np.zeros((24, 5), dtype=np.int64)
    for i in range(24):
        a[i, rng.integers(0, 5)] = rng.integers(-32768, 32768)
    add("sparse rows", a, rng.integers(-32768, 32768, 24))

    a, b = random_problem(rng, 30, 7)
    a[[0, 1, 5, 17, 29]] = 0
    b[[1, 17]] = 0
    add("all-zero rows", a, b)

    a, b = random_problem(rng, 18, 8)
    a[:, 3] = 0
    add("zero column", a, b)

    add("all zero", np.zeros((9, 4)), np.zeros(9))
    add("zero A", np.zeros((12, 3)), rng.integers(-32768, 32768, 12))
    add("zero b", random_problem(rng, 17, 4)[0], np.zeros(17))
    add("most negative", np.full((64, 1), -32768), np.full(64, -32768))
    add("most positive", np.full((64, 1), 32767), np.full(64, 32767))
    add("extremes", np.where(rng.random((40, 8)) < 0.5, -32768, 32767), np.where(rng.random(40) < 0.5, -32768, 32767))
    add("negative diagonal", -32768 * np.eye(8), np.full(8, 32767))
    add("stacked diagonals", np.vstack([32767 * np.eye(8)] * 8), rng.integers(-32768, 32768, 64))
    add("tiny", rng.integers(-9, 10, (33, 8)), rng.integers(-9, 10, 33))
    add("tiny short", rng.integers(-9, 10, (5, 5)), rng.integers(-9, 10, 5))
    add("full scale", np.clip(np.round(rng.standard_normal((64, 8)) * 20000), -32768, 32767),
        np.clip(np.round(rng.standard_normal(64) * 20000), -32768, 32767))
    add("single", [[-32768]], [32767])
    add("single tiny", [[1]], [-1])
    add("single zero", [[0]], [5])
    add("tiny and large", np.diag([1, 32767, 1, 32767]), [1, -32768, -1, 32767])
    return problems


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_qr_special_inputs(dut):
    env, rng, (client,) = await setup(dut, 121, 1, 16)
    tasks = []
    names = {}
    for index, (name, a, b) in enumerate(special_problems(rng)):
        for opcode in (0, 1):
            tag = 0x2000 + 2 * index + opcode
            names[tag] = name
            tasks.append(Task(a, b, opcode, tag))
    await run_batch(env, client, tasks, STALL_BUDGET)
    env.check(len(client.results) == len(tasks), f"{len(client.results)} records for {len(tasks)} jobs")
    for job, record in records(client):
        env.cover(f"{names[job.desc.user_tag]}_{qm.STATUS_NAMES[record['status']]}")
    conclude(env, "special inputs")


def deficient_at(rng, column, m, n=8):
    """Problem of full rank but for column, which is zero or a copy of an earlier column."""
    a, b = random_problem(rng, m, n, 8000)
    if column == 0 or rng.random() < 0.5:
        a[:, column] = 0
    else:
        a[:, column] = a[:, rng.integers(0, column)]
    return a, b


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_qr_rank_deficiency(dut):
    env = await start_env(dut, 131)
    rng = env.rng

    # client 1 has a threshold, so copied columns fail despite rounding
    clients = [QrClient(env, 0, 16, epsilon=0), QrClient(env, 1, 16, epsilon=4)]
    for client in clients:
        await client.configure()
    env.restrict_traffic()

    batches = []
    expected = {}
    for client in clients:
        tasks = []
        for column in list(range(8)) + [7]:
            for _ in range(2):
                a, b = random_problem(rng, int(rng.integers(9, 30)), 8)
                tasks.append(Task(a, b, int(rng.integers(0, 2)), tag=0x3000 + 0x100 * client.index + len(tasks)))
            for _ in range(20):
                a, b = deficient_at(rng, column, int(rng.integers(9, 40)))
                problem = qm.solve_problem(a, b, 1, client.epsilon)
                if problem.status == qm.RANK_DEF and problem.fail_col == column:
                    break
            else:
                raise RuntimeError(f"no problem deficient at column {column}")
            tag = 0x3080 + 0x100 * client.index + len(tasks)
            expected[tag] = (qm.RANK_DEF, column)
            tasks.append(Task(a, b, int(rng.integers(0, 2)), tag))

        # a diagonal exactly at the threshold fails, one LSB above it passes
        for column in (0, 3, 7) if client.epsilon else ():
            for value, status in ((client.epsilon, qm.RANK_DEF), (-client.epsilon, qm.RANK_DEF),
                                  (client.epsilon + 1, qm.DONE)):
                a = np.diag([value if k == column else 1000 for k in range(8)])
                tag = 0x30C0 + 0x100 * client.index + len(tasks)
                expected[tag] = (status, column)
                tasks.append(Task(a, rng.integers(-100, 100, 8), 1, tag))
        batches.append((client, tasks))
    await run_together(env, batches)
    for client, tasks in batches:
        env.check(len(client.results) == len(tasks), f"client {client.index}: {len(client.results)} records")
        expect_status(env, client, expected, "rank deficiency")
    conclude(env, "rank deficiency")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_qr_saturation(dut):
    env, rng, (client,) = await setup(dut, 171)

    # bidiagonal R whose inverse grows by the ratio per row, so only the solve clips
    tasks = []
    for index, (ratio, n) in enumerate(((16, 8), (64, 8), (300, 7), (32767, 8), (32767, 5), (8, 6))):
        a = np.vstack([np.eye(n) - ratio * np.eye(n, k=1), np.zeros((index, n))])
        b = rng.integers(-32768, 32768, n + index)
        tasks += [Task(a, b, opcode, 0x7000 + 2 * index + opcode) for opcode in (0, 1)]
    await run_batch(env, client, tasks, STALL_BUDGET)

    for job, record in records(client):
        clipped = job.desc.opcode == 1 and job.desc.user_tag < 0x700A
        env.check(job.problem.sat == clipped, f"saturation tag 0x{job.desc.user_tag:04x}: model SAT {job.problem.sat}")
        env.check(record["sat"] == clipped, f"saturation: {qm.describe_record(record)}")
    env.check(len(client.results) == len(tasks), "saturation: records missing")
    conclude(env, "saturation")


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_qr01_small_elements(dut):
    env, _, (client,) = await setup(dut, 141)
    tasks = [Task([[3, 1], [4, 2]], [1, -1], opcode, tag=0x0100 + opcode) for opcode in (0, 1)]
    await run_batch(env, client, tasks, STALL_BUDGET)

    # the model is checked bit for bit already, and R must also lie within 2 LSB of the exact factor
    exact = np.array([[5.0, 2.2], [0.0, 0.4]])
    for job, record in records(client):
        r, _ = returned_r(env, job)
        unit = 2.0 ** record["r_exp"]
        error = np.max(np.abs(np.triu(r) - exact / unit))
        env.check(record["status"] == qm.DONE and not record["sat"], f"QR-01: {qm.describe_record(record)}")
        env.check(error <= 2.0, f"QR-01: R {r.tolist()} at R_EXP {record['r_exp']}, {error:.2f} LSB from exact")
        env.check(r[1][1] >= 1024, f"QR-01: R_11 returned as {r[1][1]}")
    env.check(len(client.results) == 2, "QR-01: records missing")
    conclude(env, "QR-01")


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_qr05_column_near_limit(dut):
    env, _, (client,) = await setup(dut, 151)
    column = [32767, 32767, 32767, 32767, 462]
    norm = float(np.sqrt(sum(v * v for v in column)))
    tasks = [
        Task([[v] for v in column], [0] * 5, 0, tag=0x0500),
        Task([[v] for v in column], [1000] * 5, 1, tag=0x0501),
        Task([[v, v // 2] for v in column], [-1, 2, -3, 4, -5], 1, tag=0x0502),
    ]
    await run_batch(env, client, tasks, STALL_BUDGET)
    for job, record in records(client):
        r, _ = returned_r(env, job)
        seen = r[0][0] * 2.0 ** record["r_exp"]
        env.check(not record["sat"], f"QR-05 tag 0x{job.desc.user_tag:04x}: SAT set")
        env.check(abs(seen - norm) <= 2 * 2.0 ** record["r_exp"] and r[0][0] < 32767,
                  f"QR-05 tag 0x{job.desc.user_tag:04x}: R_00 {r[0][0]} at R_EXP {record['r_exp']}, norm {norm:.3f}")
    env.check(len(client.results) == 3, "QR-05: records missing")
    conclude(env, "QR-05")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_qr_reset_in_traffic(dut):
    env, rng, clients = await setup(dut, 161, 2)
    for client in clients:
        for index in range(12):
            a, b = random_problem(rng, int(rng.integers(1, 65)), int(rng.integers(1, 9)))
            client.post(Task(a, b, index % 2, tag=0x6000 + 0x100 * client.index + index))
        await client.ring_doorbell()
    await clients[0].collect(STALL_BUDGET, keep=len(clients[0].pending) - 3)

    await reset_in_traffic(env, clients, km.client_address(2, km.WIN_LIMIT), MEM_BASE + MEM_SIZE)

    # a clean batch on fresh rings
    clients = await start_clients(env, 2)
    batches = []
    for client in clients:
        tasks = []
        for index in range(10):
            a, b = random_problem(rng, int(rng.integers(1, 65)), int(rng.integers(1, 9)))
            tasks.append(Task(a, b, index % 2, tag=0x6800 + 0x100 * client.index + index))
        batches.append((client, tasks))
    await run_together(env, batches)
    env.check(all(len(c.results) == 10 for c in clients), "records missing after reset")
    conclude(env, "after reset")


def chained_solve(top, step, sign):
    """Upper triangular A, so R is A itself, whose unit diagonal and negative superdiagonal saturate x from x_5 down.

    Row 0 then sums five saturated terms near the largest column norm, which clips T_0 to the side opposite sign.
    """
    n = qm.MAX_COLS
    a = np.zeros((n, n), dtype=np.int64)
    a[0, :] = top
    for k in range(1, n):
        a[k, k] = 1
        if k >= 2:
            a[k - 1, k] = -step
    b = np.zeros(n, dtype=np.int64)
    b[n - 1] = sign * top
    return a, b


def first_sum(problem):
    """T_0 of the back substitution before its clip."""
    x = problem.x_internal
    return (problem.r[0][8] << problem.fx) - sum(problem.r[0][k] * x[k] for k in range(1, problem.n))


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_qr_back_substitution_clip(dut):
    env, _, (client,) = await setup(dut, 181)
    tasks = []
    cases = ((32000, 1024, 1), (32000, 2048, -1), (31000, 4096, 1), (32767, 1024, -1))
    for index, (top, step, sign) in enumerate(cases):
        a, b = chained_solve(top, step, sign)
        tasks += [Task(a, b, opcode, 0x7100 + 2 * index + opcode) for opcode in (0, 1)]
    await run_batch(env, client, tasks, STALL_BUDGET)

    # stimulus sanity: the first three solves clip T_0, the last keeps it in range
    for job, record in records(client):
        if job.desc.opcode != 1:
            continue
        clipped = abs(first_sum(job.problem)) >= 2**75
        env.check(clipped == (job.desc.user_tag < 0x7106), f"T_0 clip of tag 0x{job.desc.user_tag:04x}: {clipped}")
        env.check(record["sat"] and job.problem.sat, f"back substitution clip: {qm.describe_record(record)}")
    env.check(len(client.results) == len(tasks), "back substitution clip: records missing")
    conclude(env, "back substitution clip")


def changed_rows(rng, shift_row, columns, zero_rows):
    """A 64 x 8 problem scanned with small rows and rotated with full-scale rows from the seventeenth on.

    shift_row is the largest element of the scan, which sets the shift. Rows 0 to 15 use the first
    columns only, so the later rows load the other R rows. Every zero_rows-th later row has A zero.
    """
    m, n = qm.MAX_ROWS, qm.MAX_COLS
    first = qm.ROWS_READ_ONCE
    a = np.zeros((m, n), dtype=np.int64)
    b = np.zeros(m, dtype=np.int64)
    a[:first, :columns] = rng.integers(-3, 4, (first, columns))
    b[:first] = rng.integers(-3, 4, first)
    a[0, 0] = shift_row
    later_a = rng.choice([-32768, 32767], (m - first, n)) * rng.integers(1, 3, (m - first, n)) // 2
    later_a[:, 0] = np.minimum(np.abs(later_a[:, 0]), 32767)
    later_b = rng.choice([-32768, 32767], m - first)
    later_a[::zero_rows] = 0
    return a, b, (later_a, later_b)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_qr_rows_change_in_flight(dut):
    env, rng, (client,) = await setup(dut, 191)

    # a shift of 11 keeps every input within 28 bits, a shift of 25 does not
    tasks = []
    for index, (shift_row, columns, zero_rows) in enumerate(((23170, 4, 6), (1, 1, 3), (23170, 2, 2), (1, 3, 5))):
        a, b, later = changed_rows(rng, shift_row, columns, zero_rows)
        for opcode in (0, 1):
            tasks.append(Task(a, b, opcode, 0x7200 + 2 * index + opcode, later=later))
            tasks.append(Task(*random_problem(rng, 40, 8), opcode, 0x7280 + 2 * index + opcode))
    await run_batch(env, client, tasks, STALL_BUDGET)
    env.check(not env.rewrites, f"rows changed: {len(env.rewrites)} rows never read a second time")
    env.check(len(client.results) == len(tasks), "rows changed: records missing")
    conclude(env, "rows changed")
