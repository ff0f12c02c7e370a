import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import kc_model as km
import kc_stimulus as st
from kc_env import DOT_UNITS, MEM_BASE, Client, Env, cycle_now, run_batch, stretched, value_of

B_AREA = MEM_BASE + 0x30000
B_STRIDE = 0x200
SLOT = 16
COUNT = "" if DOT_UNITS == km.DOT_UNITS else f" dot_units={DOT_UNITS}"


class RhsAllocator:
    def __init__(self):
        self.next = 0

    def take(self, rng):
        base = B_AREA + B_STRIDE * self.next
        self.next += 1
        return base + 32 * int(rng.integers(0, 8))


async def start(dut, seed):
    env = Env(dut, seed)
    await env.reset()
    return env


def place_solve(env, allocator, rhs_allocator, rng, a, frac, tag, nrhs, bfrac, vectors=None):
    n = a.shape[0]
    desc = st.place(env, allocator, a, frac, tag, opcode=1, nrhs=nrhs, bfrac=bfrac,
                    b_addr=rhs_allocator.take(rng))
    for k in range(nrhs):
        b = vectors[k] if vectors is not None else rng.integers(-32768, 32768, n)
        env.write_memory(desc.b_addr + 32 * k, km.pack_b(b))
    return desc


def system(rng, n, frac):
    while True:
        a = st.spd_with_condition(rng, n, float(10 ** rng.uniform(0.0, 3.0)))
        if a is not None and km.factor(a, n, frac, 0).status == km.DONE:
            return a


def check_against_float(env, client, first=0):
    """Compare every clean solve of client.results[first:] with the float64 solve on its L."""
    checked = 0
    worst = 0.0
    for job, _ in client.results[first:]:
        r = job.result
        if job.desc.opcode != 1 or job.status != km.DONE or r.sat:
            continue
        for k, b in enumerate(job.rhs):
            error, bound = st.solve_bound(r.l_out, r.lfrac, b, job.desc.bfrac, r.xfrac, r.shift,
                                          job.desc.afrac, r.solutions[k])
            worst = max(worst, float(np.max(error / bound)))
            if np.any(error > bound):
                i = int(np.argmax(error - bound))
                env.error(f"tag 0x{job.desc.user_tag:04x} rhs {k} x[{i}]: {error[i]:.2f} LSB from "
                          f"the float solve, bound {bound[i]:.2f}")
            checked += 1
    return checked, worst


def remember_rhs(env, descs):
    saved = {}
    for desc in descs:
        if desc.opcode == 1:
            n = desc.order
            saved[desc.user_tag] = [km.unpack_b(env.memory.read(desc.b_addr + 32 * k, 2 * n), n)
                                    for k in range(desc.nrhs)]
    return saved


def attach_rhs(client, saved, first=0):
    for job, _ in client.results[first:]:
        job.rhs = saved.get(job.desc.user_tag, [])


@cocotb.test(timeout_time=stretched(2000), timeout_unit="us")
async def test_solve_random(dut):
    env = await start(dut, 101)
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 32)
    await client.configure()
    allocator = st.Allocator()
    rhs_allocator = RhsAllocator()
    descs = []
    for tag in range(40):
        n = tag % 16 + 1
        frac = 2 * int(rng.integers(0, 8))
        nrhs = tag % 4 + 1
        bfrac = int(rng.integers(0, 16))
        descs.append(place_solve(env, allocator, rhs_allocator, rng, system(rng, n, frac), frac,
                                 0x9000 + tag, nrhs, bfrac))
    saved = remember_rhs(env, descs)
    await run_batch(env, client, descs, chunk_rng=rng)
    attach_rhs(client, saved)
    checked, worst = check_against_float(env, client)
    env.check(checked >= 80, f"only {checked} right-hand sides compared with the float solve")
    env.log.info(f"float comparison: {checked} right-hand sides, worst error/bound {worst:.3f}")
    for job, seen in client.results:
        record = km.decode_record(seen)
        env.check(record["status"] == km.DONE, f"tag 0x{job.desc.user_tag:04x}: {record}")
    env.check_memory("solve random")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(2000), timeout_unit="us")
async def test_solve_mixed(dut):
    env = await start(dut, 111)
    rng = env.rng
    clients = [Client(env, c, MEM_BASE + 0x400 * c, 32) for c in range(2)]
    for client in clients:
        await client.configure()
    allocator = st.Allocator()
    rhs_allocator = RhsAllocator()
    batches = [[], []]
    for tag in range(48):
        n = int(rng.integers(1, 17))
        frac = 2 * int(rng.integers(0, 8))
        a = system(rng, n, frac)
        if tag % 2:
            desc = place_solve(env, allocator, rhs_allocator, rng, a, frac, 0xA000 + tag,
                               int(rng.integers(1, 5)), int(rng.integers(0, 16)))
        else:
            desc = st.place(env, allocator, a, frac, 0xA000 + tag, **st.random_fields(rng))
        batches[tag % 4 // 2].append(desc)
    saved = remember_rhs(env, batches[0] + batches[1])
    await env.client_write(1, km.WEIGHT, 3, privileged=True)
    for client, batch in zip(clients, batches):
        for desc in batch:
            client.post(desc)
        await client.ring_doorbell()
    for client in clients:
        await client.collect(stretched(6000))
    checked = 0
    for client in clients:
        attach_rhs(client, saved)
        checked += check_against_float(env, client)[0]
    env.check(checked > 0, "no solve compared with the float solve")
    env.check_memory("solve mixed")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(2000), timeout_unit="us")
async def test_solve_failures(dut):
    env = await start(dut, 121)
    rng = env.rng
    limit = MEM_BASE + 0x38000
    client = Client(env, 0, MEM_BASE, 32, win_limit=limit)
    await client.configure()
    allocator = st.Allocator()
    rhs_allocator = RhsAllocator()
    descs = []

    # factorization fails at its last column, so the right-hand sides stay as they are
    for n in (16, 9, 2):
        a = st.fail_at(rng, n, n - 1, 2)
        descs.append(place_solve(env, allocator, rhs_allocator, rng, a, 2, 0xB000 + n, 4, 3))
    a = st.fail_at(rng, 12, 0, 0)
    descs.append(place_solve(env, allocator, rhs_allocator, rng, a, 0, 0xB020, 2, 0))

    # read error on the right-hand sides and on A
    read_error = place_solve(env, allocator, rhs_allocator, rng, system(rng, 10, 4), 4, 0xB030, 3, 5)
    env.memory.read_errors[read_error.b_addr] = 2
    descs.append(read_error)
    read_error = place_solve(env, allocator, rhs_allocator, rng, system(rng, 16, 0), 0, 0xB031, 1, 0)
    env.memory.read_errors[read_error.a_addr] = 3
    descs.append(read_error)

    # saturation of the solution
    a = np.array([[32767, 0], [0, 1]], dtype=np.int64)
    descs.append(place_solve(env, allocator, rhs_allocator, rng, a, 0, 0xB040, 2, 0,
                             vectors=[[0, 32767], [-32768, -32768]]))

    # descriptor checks of the solve fields
    good = system(rng, 6, 2)
    for tag, fields in enumerate((
        {"nrhs": 0},
        {"nrhs": 5},
        {"nrhs": 7},
        {"b_addr": B_AREA + 0x10},
        {"b_addr": limit, "nrhs": 1},
        {"b_addr": MEM_BASE - 0x20, "nrhs": 1},
        {"b_addr": 0xFFFF_FFE0, "nrhs": 2},
    )):
        desc = place_solve(env, allocator, rhs_allocator, rng, good, 2, 0xB050 + tag, 1, 0)
        for name, value in fields.items():
            setattr(desc, name, value)
        descs.append(desc)
    desc = place_solve(env, allocator, rhs_allocator, rng, good, 2, 0xB060, 3, 15)
    desc.b_addr = limit - 96
    descs.append(desc)

    for desc in descs:
        if desc.user_tag in (0xB030, 0xB031):
            client.post(desc, read_error=True)
        else:
            client.post(desc)
    await client.ring_doorbell()
    await client.collect(stretched(4000))
    want = {0xB010: km.NOT_PD, 0xB009: km.NOT_PD, 0xB002: km.NOT_PD, 0xB020: km.NOT_PD,
            0xB030: km.READ_ERR, 0xB031: km.READ_ERR, 0xB040: km.DONE, 0xB060: km.DONE}
    for tag in range(7):
        want[0xB050 + tag] = km.BAD_DESC if tag < 4 else km.WINDOW_ERR
    for job, seen in client.results:
        record = km.decode_record(seen)
        tag = job.desc.user_tag
        env.check(record["status"] == want[tag], f"tag 0x{tag:04x}: {record}")
        if tag == 0xB040:
            env.check(record["sat"] == 1, f"saturating solve without SAT: {record}")
            env.cover("solve_sat")
    env.check_memory("solve failures")
    await env.check_dot_units()
    env.finish()


async def slot_time(env, client, allocator, rhs_allocator, solve, tag):
    """Cycles from the slot start to the slot release of one order-16 job on an idle block."""
    dut = env.dut
    rng = env.rng
    a = system(rng, 16, 0)
    if solve:
        desc = place_solve(env, allocator, rhs_allocator, rng, a, 0, tag, 4, 0)
    else:
        desc = st.place(env, allocator, a, 0, tag)
    top = dut.u_kc_chol
    client.post(desc)
    await client.ring_doorbell()
    begin = None
    while True:
        await RisingEdge(dut.clk)
        if begin is None and value_of(top.slot_start_valid) and value_of(top.slot_start_ready):
            begin = cycle_now()
        if begin is not None and value_of(top.slot_done_valid):
            end = cycle_now()
            break
    await client.collect(stretched(2000))
    return end - begin


async def batch_rate(env, clients, allocator, rhs_allocator, count, solve, tag):
    rng = env.rng
    batches = [[] for _ in clients]
    for index in range(count):
        a = system(rng, 16, 0)
        if solve:
            desc = place_solve(env, allocator, rhs_allocator, rng, a, 0, tag + index, 4, 0)
        else:
            desc = st.place(env, allocator, a, 0, tag + index)
        batches[index % len(clients)].append(desc)
    begin = cycle_now()
    for client, batch in zip(clients, batches):
        for desc in batch:
            client.post(desc)
        await client.ring_doorbell()
    for client in clients:
        await client.collect(stretched(6000))
    return count / (cycle_now() - begin)


@cocotb.test(timeout_time=stretched(3000), timeout_unit="us")
async def test_solve_figures(dut):
    env = await start(dut, 131)
    clients = [Client(env, c, MEM_BASE + 0x400 * c, 32) for c in range(4)]
    for client in clients:
        await client.configure()
    allocator = st.Allocator()
    rhs_allocator = RhsAllocator()

    factor_cycles = await slot_time(env, clients[0], allocator, rhs_allocator, False, 0xC000)
    solve_cycles = await slot_time(env, clients[0], allocator, rhs_allocator, True, 0xC001)
    added = solve_cycles - factor_cycles
    env.check(added > 0, f"solve slot time {solve_cycles} not above factor slot time {factor_cycles}")
    env.log.info(f"FIGURE solve_added_slot_cycles order=16 nrhs=4{COUNT} {added} "
                 f"(factor {factor_cycles}, factor and solve {solve_cycles}, "
                 f"{added * 3.0:.0f} ns at 3.0 ns)")

    count = 64
    factor_rate = await batch_rate(env, clients, allocator, rhs_allocator, count, False, 0xC100)
    solve_rate = await batch_rate(env, clients, allocator, rhs_allocator, count, True, 0xC200)
    env.log.info(f"FIGURE batch_rate order=16{COUNT} factor {factor_rate * 1000:.2f} jobs per 1000 cycles "
                 f"({factor_rate / 3.0e-9 / 1e6:.2f} M jobs/s)")
    env.log.info(f"FIGURE batch_rate order=16 nrhs=4{COUNT} solve {solve_rate * 1000:.2f} jobs per 1000 cycles "
                 f"({solve_rate / 3.0e-9 / 1e6:.2f} M jobs/s)")
    env.check(solve_rate > 0 and solve_rate <= factor_rate * 1.05,
              f"solve rate {solve_rate} against factor rate {factor_rate}")
    env.check_memory("solve figures")
    await env.check_dot_units()
    env.finish()
