import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import kc_model as km
import kc_stimulus as st
from kc_env import BEAT, LATENCY, MEM_BASE, MEM_SIZE, RING_AREA, Client, Env, cycle_now, run_batch, stretched, value_of

GLOBAL_REGISTERS = [km.REG_ID, km.REG_INSTANCE, km.REG_CONFIG, km.REG_IRQ_SUMMARY]
UNMAPPED = [0x010, 0x020, 0x0F0, 0x0FC, 0x134, 0x138, 0x13C, 0x174, 0x1B8, 0x1FC, 0x200, 0x7F0, 0xFFC]
READ_ONLY_CLIENT = [km.STATUS, km.HEAD, km.FAIL_INDEX]
DISPATCH_DELAYS = 20
DISPATCH_START = LATENCY - 8


async def start(dut, seed):
    env = Env(dut, seed)
    await env.reset()
    return env


def check_untouched(env, client, label):
    for index, address, _, job in client.pending:
        desc = job.desc
        env.check(env.untouched(address, address + BEAT), f"{label}: entry {index} overwritten")
        env.check(env.untouched(desc.l_addr, desc.l_addr + km.l_bytes(desc.order)),
                  f"{label}: L of entry {index} written before it was run")


async def read_all(env, label=""):
    for address in GLOBAL_REGISTERS:
        await env.read_reg(address, label=label)
    for client in range(km.NUM_CLIENTS):
        for offset in km.CLIENT_REGISTERS.values():
            await env.read_reg(km.client_address(client, offset), label=label)
    env.check_irq(label)


@cocotb.test(timeout_time=stretched(400), timeout_unit="us")
async def test_registers(dut):
    env = await start(dut, 11)
    await read_all(env, "reset: ")

    # unmapped addresses
    for address in UNMAPPED:
        await env.read_reg(address, label="unmapped: ")
        await env.read_reg(address, privileged=True, label="unmapped: ")
        await env.write_reg(address, 0xFFFFFFFF, privileged=True)

    # read-only registers
    for address in GLOBAL_REGISTERS:
        await env.write_reg(address, 0xA5A5A5A5, privileged=True)
    for client in range(km.NUM_CLIENTS):
        for offset in READ_ONLY_CLIENT:
            await env.write_reg(km.client_address(client, offset), 0xFFF, privileged=True)
    await read_all(env, "after refused writes: ")

    for client in range(km.NUM_CLIENTS):
        regs = lambda offset: km.client_address(client, offset)  # noqa: E731

        # partial strobes
        for strobe in (0x0, 0x1, 0x3, 0x7, 0xE, 0x8):
            await env.write_reg(regs(km.EPSILON), 0x1234 + client, strobe)
        await env.write_reg(regs(km.EPSILON), 0xFFFF0000 | (0x1234 + client))
        await env.read_reg(regs(km.EPSILON))

        # privilege
        for offset, value in ((km.WIN_BASE, 0x4000_1000), (km.WIN_LIMIT, 0x4000_8000), (km.WEIGHT, 7)):
            await env.write_reg(regs(offset), value)
            await env.read_reg(regs(offset))
            await env.write_reg(regs(offset), value, privileged=True)
            await env.read_reg(regs(offset))
            await env.read_reg(regs(offset), privileged=True)
        await env.write_reg(regs(km.WIN_BASE), MEM_BASE | 0x1F, privileged=True)
        await env.write_reg(regs(km.WIN_LIMIT), (MEM_BASE + MEM_SIZE) | 0x1F, privileged=True)
        await env.read_reg(regs(km.WIN_BASE))
        await env.read_reg(regs(km.WIN_LIMIT))

        # value ranges
        for value in (0, 1, 4097, 0x1FFF, 2, 4096, 16):
            await env.write_reg(regs(km.RING_SIZE), value)
            await env.read_reg(regs(km.RING_SIZE))
        for value in (0, 16, 1, 15, 3):
            await env.write_reg(regs(km.WEIGHT), value, privileged=True)
            await env.read_reg(regs(km.WEIGHT))
        for value in (16, 17, 4095, 15, 5):
            await env.write_reg(regs(km.TAIL), value)
            await env.read_reg(regs(km.TAIL))

        # ring writes restart the ring
        await env.write_reg(regs(km.RING_BASE), 0xFFFF_FFFF)
        await env.read_reg(regs(km.RING_BASE))
        await env.read_reg(regs(km.TAIL))
        await env.write_reg(regs(km.TAIL), 9)
        await env.write_reg(regs(km.RING_SIZE), 12)
        await env.read_reg(regs(km.TAIL))

        # masks
        await env.write_reg(regs(km.IRQ_ENABLE), 0xFFFFFFF8)
        await env.write_reg(regs(km.IRQ_ENABLE), 0xFFFFFFFF)
        await env.read_reg(regs(km.IRQ_ENABLE))
        await env.write_reg(regs(km.CTRL), 0xFFFFFFFE)
        await env.read_reg(regs(km.CTRL))

        # enable only with the ring inside the window
        ring_base = MEM_BASE + 0x800 * client
        await env.write_reg(regs(km.RING_BASE), ring_base)
        await env.write_reg(regs(km.RING_SIZE), 16)
        await env.write_reg(regs(km.WIN_LIMIT), ring_base + 32 * 16 - 32, privileged=True)
        await env.write_reg(regs(km.CTRL), 1)
        await env.write_reg(regs(km.WIN_LIMIT), ring_base + 32 * 16, privileged=True)
        await env.write_reg(regs(km.WIN_BASE), ring_base + 32, privileged=True)
        await env.write_reg(regs(km.CTRL), 1)
        await env.write_reg(regs(km.WIN_BASE), ring_base, privileged=True)
        env.write_memory(ring_base, bytes(32 * 16))
        env.windows[client] = (ring_base, ring_base + 32 * 16)
        await env.write_reg(regs(km.CTRL), 1)
        await env.read_reg(regs(km.STATUS))

        # enabled client refuses ring and window writes
        await env.write_reg(regs(km.CTRL), 1)
        await env.write_reg(regs(km.RING_BASE), ring_base)
        await env.write_reg(regs(km.RING_SIZE), 8)
        await env.write_reg(regs(km.WIN_BASE), ring_base, privileged=True)
        await env.write_reg(regs(km.WIN_LIMIT), ring_base + 0x1000, privileged=True)
        await env.write_reg(regs(km.EPSILON), 3)
        await env.write_reg(regs(km.WEIGHT), 2, privileged=True)
        await env.write_reg(regs(km.TAIL), 0)
        await read_all(env, f"client {client} enabled: ")

        # disable, drain and the drained interrupt
        await env.write_reg(regs(km.CTRL), 0)
        if await env.wait_drained(client):
            env.model.became_drained(client)
        await ClockCycles(dut.clk, 2)
        await read_all(env, f"client {client} drained: ")
        await env.write_reg(regs(km.IRQ_STATUS), 0)
        await env.write_reg(regs(km.IRQ_ENABLE), 0)
        await ClockCycles(dut.clk, 2)
        env.check_irq(f"client {client} irq masked: ")
        await env.write_reg(regs(km.IRQ_ENABLE), km.IRQ_DRAINED)
        await ClockCycles(dut.clk, 2)
        env.check_irq(f"client {client} irq enabled: ")
        await env.read_reg(km.REG_IRQ_SUMMARY)
        await env.write_reg(regs(km.IRQ_STATUS), km.IRQ_DRAINED)
        await ClockCycles(dut.clk, 2)
        await read_all(env, f"client {client} cleared: ")

    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(600), timeout_unit="us")
async def test_every_order(dut):
    env = await start(dut, 21)
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 8)
    await client.configure()
    allocator = st.Allocator()
    for n in range(1, 17):
        frac = 2 * int(rng.integers(0, 8))
        a = st.good_spd(rng, n, frac)
        desc = st.place(env, allocator, a, frac, 0x100 + n)
        await run_batch(env, client, [desc])
    await read_all(env, "every order: ")
    env.check_memory("every order")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(1000), timeout_unit="us")
async def test_mixed_batch(dut):
    env = await start(dut, 31)
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 32)
    await client.configure(irq_enable=km.IRQ_DONE)
    allocator = st.Allocator()
    descs = []
    for tag in range(72):
        n = int(rng.integers(1, 17))
        frac = 2 * int(rng.integers(0, 8))
        a = st.good_spd(rng, n, frac)
        fields = st.random_fields(rng) if tag % 5 == 0 else {}
        descs.append(st.place(env, allocator, a, frac, 0x3000 + tag, **fields))
    await run_batch(env, client, descs, chunk_rng=rng)
    phases = {km.decode_record(seen)["phase"] for _, seen in client.results}
    env.check(phases == {0, 1}, f"records carried phases {phases}, expected both")
    await read_all(env, "mixed batch: ")
    env.check(value_of(dut.irq) == 1, "irq_o[0] low after records with DONE enabled")
    await env.client_write(0, km.IRQ_STATUS, km.IRQ_DONE)
    await ClockCycles(dut.clk, 2)
    await read_all(env, "mixed batch cleared: ")
    env.check_memory("mixed batch")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(400), timeout_unit="us")
async def test_order_one(dut):
    env = await start(dut, 41)
    client = Client(env, 0, MEM_BASE, 16)
    await client.configure()
    allocator = st.Allocator()
    descs = []
    values = {}
    for value in (1, 32767, 0, -32768, 2, 16384, -1, 3):
        for frac in (0, 14):
            a = np.array([[value]], dtype=np.int64)
            tag = 0x4000 + len(descs)
            values[tag] = value
            descs.append(st.place(env, allocator, a, frac, tag))
    await run_batch(env, client, descs)
    for job, seen in client.results:
        value = values[job.desc.user_tag]
        if value <= 0:
            record = km.decode_record(seen)
            env.check(record["status"] == km.NOT_PD and record["fail_col"] == 0,
                      f"order 1 with A_00 {value}: record {record}")
    await read_all(env, "order one: ")
    env.check_memory("order one")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(600), timeout_unit="us")
async def test_diagonal_extremes(dut):
    env = await start(dut, 51)
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 32)
    await client.configure()
    allocator = st.Allocator()
    matrices = [
        np.eye(16, dtype=np.int64) * 32767,
        np.eye(16, dtype=np.int64),
        np.diag([32767 if i % 2 == 0 else 1 for i in range(16)]).astype(np.int64),
        np.diag([1] + [32767] * 15).astype(np.int64),
        st.kms_matrix(16, 0.99, 32767),
        st.kms_matrix(16, 0.5, 32767),
        st.kms_matrix(8, 0.9, 1000),
        2 * np.eye(16, dtype=np.int64) - np.eye(16, k=1, dtype=np.int64) - np.eye(16, k=-1, dtype=np.int64),
        np.array([[32767, 32766], [32766, 32767]], dtype=np.int64),
        np.array([[32767, -32767], [-32767, 32767]], dtype=np.int64),
        np.array([[32767, -32768], [-32768, 32767]], dtype=np.int64),
        np.array([[-32768, 0], [0, 32767]], dtype=np.int64),
    ]

    # indefinite matrices whose column 0 saturates before a later pivot fails
    matrices += [
        np.array(m, dtype=np.int64)
        for m in (
            [[1, 32767], [32767, 32767]],
            [[1, -32768], [-32768, 32767]],
            [[2, 32767], [32767, 32767]],
            [[16, 2000, 0], [2000, 32767, 0], [0, 0, 32767]],
            [[1, 0, 32767], [0, 32767, 0], [32767, 0, 32767]],
            [[1, 1, 1], [1, 1, 1], [1, 1, 2]],
        )
    ]
    for _ in range(4):
        matrices.append(st.good_spd(rng, int(rng.integers(2, 17)), 0, diagonal_max=32767))
        matrices.append(st.good_spd(rng, int(rng.integers(2, 17)), 0, diagonal_max=int(rng.integers(2, 9))))
    descs = []
    for tag, a in enumerate(matrices):
        for frac in (0, 14):
            descs.append(st.place(env, allocator, a, frac, 0x5000 + 16 * tag + frac))
    await run_batch(env, client, descs)
    await read_all(env, "diagonal extremes: ")
    env.check_memory("diagonal extremes")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(800), timeout_unit="us")
async def test_failures(dut):
    env = await start(dut, 61)
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 32)
    await client.configure()
    allocator = st.Allocator()

    # last column failure among good matrices
    descs = []
    for tag in range(12):
        n = int(rng.integers(4, 17))
        descs.append(st.place(env, allocator, st.good_spd(rng, n, 4), 4, 0x6000 + tag))
    descs.insert(6, st.place(env, allocator, st.fail_at(rng, 16, 15, 4), 4, 0x60FF))
    await run_batch(env, client, descs)

    # every column of an order-16 matrix
    descs = []
    for column in range(16):
        frac = 2 * (column % 8)
        a = st.fail_at(rng, 16, column, frac, margin=1 + column % 3)
        descs.append(st.place(env, allocator, a, frac, 0x6100 + column))
    await run_batch(env, client, descs)
    for job, seen in client.results[13:]:
        record = km.decode_record(seen)
        column = job.desc.user_tag & 0xF
        env.check(record["status"] == km.NOT_PD and record["fail_col"] == column,
                  f"failure at column {column}: record {record}")

    # pivot threshold from EPSILON
    client.epsilon = 0x0180
    await env.client_write(0, km.EPSILON, client.epsilon)
    descs = []
    for column in (1, 7, 15):
        a = st.fail_at(rng, 16, column, 0, margin=0, epsilon=client.epsilon)
        descs.append(st.place(env, allocator, a, 0, 0x6200 + column))
    descs.append(st.place(env, allocator, st.good_spd(rng, 9, 2, epsilon=client.epsilon), 2, 0x6210))
    await run_batch(env, client, descs)

    # a ring write restarts the ring at entry 0 with phase 1
    env.check(client.ring.phase == 0, "ring did not reach its second pass")
    await client.disable()
    await client.resize(8)
    await client.enable()
    await read_all(env, "ring restarted: ")
    before = len(client.results)
    descs = [st.place(env, allocator, st.good_spd(rng, n, 0), 0, 0x6300 + n) for n in (3, 12)]
    await run_batch(env, client, descs)
    for job, seen in client.results[before:]:
        env.check(km.decode_record(seen)["phase"] == 1, f"tag 0x{job.desc.user_tag:04x}: phase not 1")

    await read_all(env, "failures: ")
    env.check_memory("failures")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(800), timeout_unit="us")
async def test_disable_in_traffic(dut):
    env = await start(dut, 91)
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 64)
    await client.configure(irq_enable=km.IRQ_DRAINED)
    allocator = st.Allocator()
    # more jobs than one client's tags, so that some are still undispatched at the disable
    for tag in range(60):
        n = int(rng.integers(1, 17))
        client.post(st.place(env, allocator, st.good_spd(rng, n, 6), 6, 0x9000 + tag))
    await client.ring_doorbell()
    await client.collect(stretched(3000), keep=len(client.pending) - 5)

    # disable with work queued, drain, and check that HEAD stays put
    await client.disable()
    await client.sync_head()
    await ClockCycles(dut.clk, 400)
    head = await client.sync_head()
    env.check(head == client.head and client.pending, f"HEAD moved to {head} while drained")
    await read_all(env, "drained: ")
    env.check(value_of(dut.irq) == 1, "irq_o[0] low after the drain with DRAINED enabled")
    await env.client_write(0, km.IRQ_STATUS, km.IRQ_DRAINED | km.IRQ_DONE)

    # enable again and finish the ring
    await client.enable()
    await client.collect(stretched(3000))
    await read_all(env, "disable in traffic: ")
    env.check_memory("disable in traffic")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(1500), timeout_unit="us")
async def test_disable_at_dispatch(dut):
    env = await start(dut, 92)
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 64)
    await client.configure()
    allocator = st.Allocator()
    outcomes = []

    # without read backpressure the descriptor data returns a fixed time after its
    # address, and the disable write is placed one cycle later in every round
    env.memory.r.clear_pause_generator()
    env.memory.r.pause = False
    for delay in range(DISPATCH_DELAYS):
        n = int(rng.integers(2, 9))
        client.post(st.place(env, allocator, st.good_spd(rng, n, 4), 4, 0x9400 + delay))
        index, entry = client.pending[-1][0], client.pending[-1][1]
        env.monitor.trace = []
        await client.ring_doorbell()
        start_cycle = cycle_now()
        while not any(e[1] == "ar" and e[3] == entry for e in env.monitor.trace):
            if cycle_now() - start_cycle > stretched(2000):
                env.error(f"delay {delay}: descriptor of entry {index} not read")
                env.finish()
            await RisingEdge(dut.clk)
        requested = next(e[0] for e in env.monitor.trace if e[1] == "ar" and e[3] == entry)
        env.monitor.trace = None
        await ClockCycles(dut.clk, requested + DISPATCH_START + delay - cycle_now())
        await client.disable()

        # a job dispatched up to the disable cycle runs, the next entry stays untouched
        await client.sync_head()
        kept = not client.pending
        outcomes.append(kept)
        env.check(client.head == (index + 1 if kept else index) % client.ring.size,
                  f"delay {delay}: HEAD {client.head} after the drain, entry {index}")
        check_untouched(env, client, f"delay {delay}")
        await ClockCycles(dut.clk, 200)
        head = await client.sync_head()
        env.check(head == client.head, f"delay {delay}: HEAD moved to {head} while drained")
        env.cover("disable_kept" if kept else "disable_dropped")

        await client.enable()
        await client.collect(stretched(3000))

    env.log.info("kept at each delay: " + "".join("k" if kept else "d" for kept in outcomes))
    boundary = [k for k in range(1, len(outcomes)) if outcomes[k] and not outcomes[k - 1]]
    env.check(len(boundary) == 1 and outcomes == sorted(outcomes),
              f"no single step from dropped to kept over the delays: {outcomes}")
    await read_all(env, "disable at dispatch: ")
    env.check_memory("disable at dispatch")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(800), timeout_unit="us")
async def test_reset_in_traffic(dut):
    env = await start(dut, 71)
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 32)
    await client.configure()
    allocator = st.Allocator()
    for tag in range(24):
        n = int(rng.integers(4, 17))
        client.post(st.place(env, allocator, st.good_spd(rng, n, 2), 2, 0x7000 + tag))
    await client.ring_doorbell()
    await client.collect(stretched(3000), keep=len(client.pending) - 3)

    # bytes the interrupted jobs may have touched
    allowed = np.zeros(MEM_SIZE, dtype=bool)
    allowed[0:RING_AREA] = True
    for _, _, _, job in client.pending:
        start_offset = job.desc.l_addr - MEM_BASE
        allowed[start_offset : start_offset + km.l_bytes(job.desc.order)] = True

    window_base = MEM_BASE + 0x20
    await env.reset_in_traffic(
        lambda: env.regs.start_write(km.client_address(0, km.WIN_BASE), window_base, privileged=True)
    )
    for edge in range(2):
        await RisingEdge(dut.clk)
        for name in ("s_apb_pready", "m_axi_awvalid", "m_axi_arvalid", "m_axi_wvalid",
                     "m_axi_bready", "m_axi_rready"):
            env.check(value_of(getattr(dut, name)) == 0,
                      f"{name} high on edge {edge + 1} after rst_ni rose")
        env.check(value_of(dut.irq) == 0, f"irq high on edge {edge + 1} after rst_ni rose")
    error, _ = await env.regs.finish()
    env.check(not error, "first write after reset refused")
    env.check(not env.model.write(km.client_address(0, km.WIN_BASE), window_base, privileged=True),
              "model refused the first write")
    await ClockCycles(dut.clk, 2)
    await read_all(env, "after reset: ")

    seen = np.frombuffer(bytes(env.memory.data), dtype=np.uint8)
    expected = np.frombuffer(bytes(env.expected), dtype=np.uint8)
    changed = np.nonzero((seen != expected) & ~allowed)[0]
    env.check(len(changed) == 0,
              f"reset: {len(changed)} bytes changed outside live jobs, first at "
              f"{[hex(MEM_BASE + int(o)) for o in changed[:4]]}")
    env.accept_memory()
    env.job_ranges.clear()

    # clean batch after reset
    client = Client(env, 0, MEM_BASE + 0x400, 16)
    await client.configure()
    descs = []
    for tag in range(20):
        n = int(rng.integers(1, 17))
        descs.append(st.place(env, allocator, st.good_spd(rng, n, 0), 0, 0x7100 + tag))
    await run_batch(env, client, descs)
    await read_all(env, "after reset: ")
    env.check_memory("after reset")
    await env.check_dot_units()
    env.finish()


@cocotb.test(timeout_time=stretched(800), timeout_unit="us")
async def test_bad_descriptors(dut):
    env = await start(dut, 81)
    rng = env.rng
    limit = MEM_BASE + 0x20000
    client = Client(env, 0, MEM_BASE, 64, win_limit=limit)
    await client.configure()
    allocator = st.Allocator()

    def good(n, tag, **fields):
        return st.place(env, allocator, st.good_spd(rng, n, 2), 2, tag, **fields)

    def bad(n, tag, **fields):
        desc = good(n, tag)
        for name, value in fields.items():
            setattr(desc, name, value)
        return desc

    outside = MEM_BASE + 0x30000
    descs = [
        good(4, 0x8000),
        bad(4, 0x8001, opcode=1),
        bad(4, 0x8002, opcode=2),
        bad(4, 0x8003, opcode=15),
        bad(4, 0x8004, order=0),
        good(16, 0x8005),
        bad(16, 0x8006, order=17),
        bad(16, 0x8007, order=31),
        bad(6, 0x8008, afrac=1),
        bad(6, 0x8009, afrac=15),
        bad(6, 0x800A, afrac=13),
        good(6, 0x800B, **st.random_fields(rng)),
    ]
    for tag, delta in ((0x800C, 2), (0x800D, 16)):
        desc = good(5, tag)
        desc.a_addr += delta
        descs.append(desc)
    desc = good(5, 0x800E)
    desc.l_addr += 4
    descs.append(desc)
    desc = good(8, 0x800F, opcode=1)
    desc.a_addr = outside
    descs.append(desc)

    # window errors
    descs.append(bad(5, 0x8010, a_addr=MEM_BASE - 0x400))
    descs.append(bad(8, 0x8011, a_addr=limit - 64))
    descs.append(bad(16, 0x8012, l_addr=limit - 320))
    descs.append(bad(3, 0x8013, l_addr=limit - 32))
    descs.append(bad(16, 0x8014, a_addr=0xFFFF_FFE0))
    descs.append(bad(16, 0x8015, l_addr=0xFFFF_FFE0))
    descs.append(bad(4, 0x8016, a_addr=outside))
    descs.append(bad(4, 0x8017, l_addr=outside))

    descs.append(good(7, 0x8018))
    await run_batch(env, client, descs)
    for job, seen in client.results:
        record = km.decode_record(seen)
        env.check(record["status"] == job.status, f"tag 0x{job.desc.user_tag:04x}: {record}")

    # ranges that end exactly at a lowered window limit, set after a drain
    async def lower_window(new_limit):
        await env.client_write(0, km.CTRL, 0)
        if await env.wait_drained(0):
            env.model.became_drained(0)
        client.win_limit = new_limit
        env.windows[0] = (client.win_base, new_limit)
        await env.client_write(0, km.WIN_LIMIT, new_limit, privileged=True)
        await env.client_write(0, km.CTRL, 1)

    limit -= 0x1000
    await lower_window(limit)
    await run_batch(env, client, [bad(16, 0x8020, l_addr=limit - 352), good(3, 0x8021)])

    limit -= 0x1000
    await lower_window(limit)
    a = st.good_spd(rng, 4, 0)
    env.write_memory(limit - 32, km.pack_a(a, 4))
    descs = [
        km.Descriptor(order=4, user_tag=0x8030, a_addr=limit - 32, l_addr=allocator.take().l_addr),
        good(5, 0x8031),
    ]
    await run_batch(env, client, descs)
    for job, seen in client.results[-4:]:
        record = km.decode_record(seen)
        env.check(record["status"] == km.DONE, f"tag 0x{job.desc.user_tag:04x}: {record}")
    await read_all(env, "bad descriptors: ")
    env.check_memory("bad descriptors")
    await env.check_dot_units()
    env.finish()
