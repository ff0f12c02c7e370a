from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Event, RisingEdge, with_timeout

import kc_model as km
import kc_stimulus as st
from kc_env import (BEAT, CLOCK_NS, DOT_UNITS, JOB_STRIDE, LATENCY, MAX_READS, MEM_BASE, MEM_SIZE, Client, Env,
                    cycle_now, stretched, value_of)
from kc_measure import at_count, figure

SLVERR = 2
DECERR = 3
STALL = stretched(3000)
ENABLED = 1
DRAINED = 2
HALTED = 4
DRAIN_LIMIT = 16384 // DOT_UNITS
RHS = 4
# a client holds at most 40 of the 48 job tags
MAX_TAGS_PER_CLIENT = 40
CLIENTS = range(km.NUM_CLIENTS)
GLOBAL_REGISTERS = [km.REG_ID, km.REG_INSTANCE, km.REG_CONFIG, km.REG_IRQ_SUMMARY]


async def start(dut, seed):
    env = Env(dut, seed)
    await env.reset()
    return env


async def guarded(env, body, cycles):
    await with_timeout(body, stretched(cycles) * CLOCK_NS, "ns")
    await env.check_dot_units()
    env.finish()


async def make_clients(env, sizes=(32, 32, 32, 32), weights=(1, 1, 1, 1),
                       epsilons=(0, 0, 0, 0), irq_enable=0):
    clients = []
    for c in CLIENTS:
        base, limit = st.window(c)
        client = Client(env, c, base, sizes[c], win_base=base, win_limit=limit,
                        epsilon=epsilons[c])
        await env.client_write(c, km.WEIGHT, weights[c], privileged=True)
        await client.configure(irq_enable)
        clients.append(client)
    return clients


async def drive(client, items, budget=STALL):
    """Post (descriptor, error flags) items as the ring allows and collect every record."""
    queue = deque(items)
    while queue or client.pending:
        posted = False
        while queue and client.free_entries() > 0:
            item = queue.popleft()
            desc, flags = item if isinstance(item, tuple) else (item, {})
            client.post(desc, **flags)
            posted = True
        if posted:
            await client.ring_doorbell()
        keep = max(len(client.pending) - 4, 0) if queue else 0
        if not await client.collect(budget, keep):
            return False
    return True


async def together(*coroutines):
    tasks = [cocotb.start_soon(c) for c in coroutines]
    return [await task for task in tasks]


async def read_all(env, label=""):
    for address in GLOBAL_REGISTERS:
        await env.read_reg(address, label=label)
    for client in CLIENTS:
        for offset in km.CLIENT_REGISTERS.values():
            await env.read_reg(km.client_address(client, offset), label=label)
    env.check_irq(label)


async def wait_status(env, client, mask, budget=STALL):
    start = cycle_now()
    while True:
        status = await env.client_read(client, km.STATUS, check=False)
        if status & mask:
            return status
        if cycle_now() - start > budget:
            env.error(f"client {client}: STATUS 0x{status:x} lacks 0x{mask:x} after {budget} cycles")
            return status
        await ClockCycles(env.dut.clk, 8)


def check_records_once(env, clients):
    """Each ring entry saw as many record writes as records were retired from it."""
    for client in clients:
        start, end = env.record_ranges.get(client.index, (client.ring.base, client.ring.base))
        expected = {}
        for address in client.retired:
            expected[address] = expected.get(address, 0) + 1
        seen = {a: n for a, n in env.monitor.record_writes.items() if start <= a < end}
        for address in sorted(set(seen) | set(expected)):
            if seen.get(address, 0) != expected.get(address, 0):
                env.error(
                    f"client {client.index} entry {(address - start) // BEAT}: "
                    f"{seen.get(address, 0)} record writes, expected {expected.get(address, 0)}"
                )


async def final_checks(env, clients, label):
    for client in clients:
        await client.sync_head()
        env.check(not client.pending, f"{label}: client {client.index} has {len(client.pending)} records missing")
    await ClockCycles(env.dut.clk, 2)
    await read_all(env, f"{label}: ")
    check_records_once(env, clients)
    env.check_memory(label)


def check_untouched(env, client, label):
    """Entries from HEAD on still hold their descriptors and their L ranges were not written."""
    for index, address, _, job in client.pending:
        env.check(env.untouched(address, address + BEAT),
                  f"{label}: entry {index} overwritten before it was run")
        desc = job.desc
        env.check(env.untouched(desc.l_addr, desc.l_addr + km.l_bytes(desc.order)),
                  f"{label}: L of entry {index} written before it was run")


def ring_reads_below(env, trace, client, head):
    ring = client.ring
    for event in trace:
        if event[1] != "ar":
            continue
        address = event[3]
        if ring.base <= address < ring.entry_address(head):
            env.error(
                f"client {client.index}: entry {(address - ring.base) // BEAT} read again "
                f"after the restart at {head}, a record read as a descriptor"
            )


def spans(trace, owner):
    """Memory wait intervals of the requests that owner(kind, id, address) claims."""
    reads = {}
    writes = deque()
    intervals = []
    for event in trace:
        cycle, kind = event[0], event[1]
        if kind == "ar":
            reads[event[2]] = (cycle, event[3])
        elif kind == "r":
            issued = reads.pop(event[2], None)
            if issued and owner("r", None, issued[1]):
                intervals.append((issued[0], cycle))
        elif kind == "aw":
            writes.append((cycle, event[2], event[3]))
        elif kind == "b":
            for index, (issued, awid, address) in enumerate(writes):
                if awid == event[2]:
                    del writes[index]
                    if owner("w", awid, address):
                        intervals.append((issued, cycle))
                    break
    return intervals


def covered(intervals, start, end):
    total = 0
    last = start
    for low, high in sorted(intervals):
        low, high = max(low, last), min(high, end)
        if high > low:
            total += high - low
            last = high
    return total


# isolation


@cocotb.test(timeout_time=stretched(1500), timeout_unit="us")
async def test_four_clients(dut):
    env = await start(dut, 101)
    rng = env.rng
    epsilons = (0, 0x40, 0x180, 0x10)
    clients = await make_clients(env, weights=(4, 2, 1, 1), epsilons=epsilons)
    env.restrict_traffic()
    allocators = [st.window_allocator(c) for c in CLIENTS]

    async def body():
        # client 0 fills every slot with order 16
        big = st.spd_jobs(env, rng, allocators[0], [16] * 16, 0x1000)
        env.check(await drive(clients[0], big), "order-16 wave stalled")

        # the other clients reuse those slots with smaller orders
        waves = []
        for c in (1, 2, 3):
            orders = rng.integers(1, 9, 12)
            waves.append(drive(clients[c], st.spd_jobs(env, rng, allocators[c], orders, 0x1000 * (c + 1),
                                                        epsilons[c])))
        env.check(all(await together(*waves)), "small-order wave stalled")

        # shared matrices at the pivot threshold
        shared = []
        for column in (3, 9, 15):
            shared.append((column, st.fail_at(rng, 16, column, 0, margin=0, epsilon=0x180)))
        mixed = []
        for c in CLIENTS:
            orders = rng.integers(1, 17, 20)
            descs = st.spd_jobs(env, rng, allocators[c], orders, 0x1000 * (c + 1) + 0x100, epsilons[c])
            for column, a in shared:
                descs.insert(int(rng.integers(0, len(descs))),
                             st.place(env, allocators[c], a, 0, 0x1000 * (c + 1) + 0x200 + column))
            mixed.append(drive(clients[c], descs))
        env.check(all(await together(*mixed)), "mixed wave stalled")

        statuses = {}
        for client in clients:
            for job, _ in client.results:
                if job.desc.user_tag & 0xF00 == 0x200:
                    statuses.setdefault(job.desc.user_tag & 0xF, set()).add(job.status)
        env.check(any(len(s) > 1 for s in statuses.values()),
                  f"stimulus: shared matrices end alike under every EPSILON {statuses}")
        await final_checks(env, clients, "four clients")

    await guarded(env, body(), 60000)


# errors


@cocotb.test(timeout_time=stretched(1000), timeout_unit="us")
async def test_read_error(dut):
    env = await start(dut, 102)
    rng = env.rng
    clients = await make_clients(env)
    env.restrict_traffic()
    batches = []
    rules = []
    for c in CLIENTS:
        allocator = st.window_allocator(c)
        descs = st.spd_jobs(env, rng, allocator, rng.integers(1, 17, 16), 0x2000 + 0x100 * c)
        if c == 1:
            # one beat in the middle of a burst, then every beat of a job
            for position, n, response, whole in ((5, 16, SLVERR, False), (10, 12, DECERR, True)):
                desc = st.spd_jobs(env, rng, allocator, [n], 0x2180 + position)[0]
                if whole:
                    low, high = desc.a_addr, desc.a_addr + km.a_bytes(n)
                else:
                    low, high = desc.a_addr + 2 * BEAT, desc.a_addr + 3 * BEAT
                rules.append(env.memory.fail_reads(low, high, response, whole, count=None))
                env.forbid(desc.l_addr, desc.l_addr + km.l_bytes(n), f"L of read-error tag 0x{desc.user_tag:04x}")
                descs.insert(position, (desc, {"read_error": True}))
        batches.append(drive(clients[c], descs))

    async def body():
        env.check(all(await together(*batches)), "batch stalled")
        for rule in rules:
            env.check(len(rule["hits"]) >= 1, f"read error at 0x{rule['start']:08x} never injected")
        failed = [job.desc.user_tag for client in clients for job, seen in client.results
                  if km.decode_record(seen)["status"] == km.READ_ERR]
        env.check(sorted(failed) == [0x2185, 0x218A], f"READ_ERR records {[hex(t) for t in failed]}")
        await final_checks(env, clients, "read error")

    await guarded(env, body(), 30000)


@cocotb.test(timeout_time=stretched(1000), timeout_unit="us")
async def test_write_error(dut):
    env = await start(dut, 103)
    rng = env.rng
    clients = await make_clients(env)
    env.restrict_traffic()
    batches = []
    rules = []
    for c in CLIENTS:
        allocator = st.window_allocator(c)
        descs = st.spd_jobs(env, rng, allocator, rng.integers(1, 17, 16), 0x3000 + 0x100 * c)
        if c in (0, 3):
            n = 16 if c == 0 else 9
            desc = st.spd_jobs(env, rng, allocator, [n], 0x3080 + c)[0]
            if c == 0:
                # the second reciprocal beat
                low = desc.l_addr + km.recip_offset(n) + BEAT
                response = DECERR
            else:
                low = desc.l_addr
                response = SLVERR
            rules.append(env.memory.fail_writes(low, low + BEAT, response, awid=0))
            descs.insert(7, (desc, {"write_error": True}))
        batches.append(drive(clients[c], descs))

    async def body():
        env.check(all(await together(*batches)), "batch stalled")
        for rule in rules:
            env.check(len(rule["hits"]) >= 1, f"write error at 0x{rule['start']:08x} never injected")
        failed = [job.desc.user_tag for client in clients for job, seen in client.results
                  if km.decode_record(seen)["status"] == km.WRITE_ERR]
        env.check(sorted(failed) == [0x3080, 0x3083], f"WRITE_ERR records {[hex(t) for t in failed]}")
        await final_checks(env, clients, "write error")

    await guarded(env, body(), 30000)


async def halt_and_recover(env, client, descs, clean, cause, expected_index, label):
    """Run descs until the client halts, check the halted state, enable again and finish."""
    c = client.index
    for desc in descs:
        client.post(desc)
    await client.ring_doorbell()
    await wait_status(env, c, HALTED)
    fail_index = expected_index()
    env.model.halt(c, cause, fail_index)
    if await env.wait_drained(c):
        env.model.became_drained(c)
    head = await client.sync_head()
    env.log.info(f"{label}: client {c} halted with FAIL_INDEX {fail_index}, drained at HEAD {head}, "
                 f"{len(client.pending)} entries left")
    check_untouched(env, client, label)
    for offset in km.CLIENT_REGISTERS.values():
        await env.read_reg(km.client_address(c, offset), label=f"{label} halted: ")
    env.check_irq(f"{label} halted: ")
    env.check(value_of(env.dut.irq) >> c & 1, f"{label}: irq_o[{c}] low after the halt")

    # enable again, which must resume at HEAD
    await env.client_write(c, km.IRQ_STATUS, km.IRQ_DONE | km.IRQ_ERROR | km.IRQ_DRAINED)
    env.monitor.trace = []
    await client.enable()
    for offset in (km.STATUS, km.FAIL_INDEX, km.IRQ_STATUS):
        await env.read_reg(km.client_address(c, offset), label=f"{label} enabled again: ")
    ok = await client.collect(STALL)
    ring_reads_below(env, env.monitor.trace, client, head)
    env.monitor.trace = None
    return fail_index, head, ok and await drive(client, clean)


@cocotb.test(timeout_time=stretched(1000), timeout_unit="us")
async def test_descriptor_error(dut):
    env = await start(dut, 104)
    rng = env.rng
    clients = await make_clients(env, irq_enable=km.IRQ_ERROR)
    env.restrict_traffic()
    allocators = [st.window_allocator(c) for c in CLIENTS]
    victim = clients[1]
    entry = victim.ring.entry_address(12)
    rule = env.memory.fail_reads(entry, entry + BEAT, SLVERR)

    def first_failed():
        env.check(len(rule["hits"]) == 1, f"descriptor read error injected {len(rule['hits'])} times")
        return (rule["hits"][0] - victim.ring.base) // BEAT if rule["hits"] else 0

    descs = st.spd_jobs(env, rng, allocators[1], rng.integers(4, 17, 24), 0x4100)
    clean = st.spd_jobs(env, rng, allocators[1], rng.integers(1, 17, 14), 0x4180)
    others = [drive(clients[c], st.spd_jobs(env, rng, allocators[c], rng.integers(1, 17, 36), 0x4000 + 0x100 * c))
              for c in (0, 2, 3)]

    async def body():
        results = await together(
            halt_and_recover(env, victim, descs, clean, km.HALT_DESC_READ, first_failed, "descriptor error"),
            *others,
        )
        fail_index, head, ok = results[0]
        env.check(ok and all(results[1:]), "batch stalled")
        env.check(head <= fail_index, f"HEAD {head} passed the failed entry {fail_index}")
        await final_checks(env, clients, "descriptor error")

    await guarded(env, body(), 40000)


@cocotb.test(timeout_time=stretched(1000), timeout_unit="us")
async def test_record_error(dut):
    env = await start(dut, 105)
    rng = env.rng
    clients = await make_clients(env, sizes=(32, 32, 64, 32), irq_enable=km.IRQ_ERROR)
    env.restrict_traffic()
    allocators = [st.window_allocator(c) for c in CLIENTS]
    victim = clients[2]
    rules = {}
    for index, response in ((6, SLVERR), (9, DECERR)):
        address = victim.ring.entry_address(index)
        rules[index] = env.memory.fail_writes(address, address + BEAT, response, awid=3, count=1)

    descs = st.spd_jobs(env, rng, allocators[2], rng.integers(1, 17, 44), 0x5200)
    clean = st.spd_jobs(env, rng, allocators[2], rng.integers(1, 17, 16), 0x5280)
    others = [drive(clients[c], st.spd_jobs(env, rng, allocators[c], rng.integers(1, 17, 32), 0x5000 + 0x100 * c))
              for c in (0, 1, 3)]

    async def body():
        results = await together(
            halt_and_recover(env, victim, descs, clean, km.HALT_RECORD_WRITE, lambda: 6, "record error"),
            *others,
        )
        _, head, ok = results[0]
        env.check(ok and all(results[1:]), "batch stalled")
        env.check(head >= 7, f"HEAD {head} stopped before the failed record 6")
        env.check(len(rules[9]["hits"]) == int(head > 9), f"record 9 failed {len(rules[9]['hits'])} times, HEAD {head}")
        await final_checks(env, clients, "record error")

    await guarded(env, body(), 40000)


# disable and drain


async def measure_drain(env, victim, owned, label):
    """Disable the victim, wait for DRAINED on its irq line and check the net drain time.

    Returns the drain cycle, or None when the client did not drain.
    """
    c = victim.index
    in_flight = len(victim.pending)

    # irq_o carries DRAINED alone, which gives the exact drain cycle
    await env.client_write(c, km.CTRL, 0)
    disabled = cycle_now()
    while not value_of(env.dut.irq) >> c & 1:
        await RisingEdge(env.dut.clk)
        if cycle_now() - disabled > stretched(20000):
            env.error(f"client {c} did not drain")
            return None
    drained = cycle_now()
    env.model.became_drained(c)
    total = drained - disabled
    memory = covered(spans(env.monitor.trace, owned), disabled, drained)
    await victim.sync_head()
    env.log.info(f"drain: {total} cycles from the disable write to DRAINED, {memory} of them "
                 f"waiting on memory, {total - memory} net, {in_flight - len(victim.pending)} records "
                 f"written after the disable")
    figure(at_count(f"drain time with {label}, whole drain"), total, unit="cycles")
    figure(at_count(f"drain time with {label}, net of memory time"), total - memory, f"<= {DRAIN_LIMIT}",
           "cycles")
    env.check(total - memory <= DRAIN_LIMIT, f"drain took {total - memory} cycles net of memory time")
    return drained


async def resume_after_drain(env, victim):
    c = victim.index
    check_untouched(env, victim, "drain")
    for offset in km.CLIENT_REGISTERS.values():
        await env.read_reg(km.client_address(c, offset), label="drained: ")
    await env.client_write(c, km.IRQ_STATUS, km.IRQ_DRAINED | km.IRQ_DONE)
    await victim.enable()
    return await victim.collect(STALL)


def solve_jobs(env, rng, allocator, count, tag_base):
    """Order-16 solves with four right-hand sides at the top of each job buffer."""
    descs = []
    for index in range(count):
        frac = 2 * int(rng.integers(0, 8))
        desc = st.place(env, allocator, st.good_spd(rng, 16, frac), frac, tag_base + index, opcode=1,
                        nrhs=RHS, bfrac=int(rng.integers(0, 16)))
        desc.b_addr = desc.a_addr + JOB_STRIDE - BEAT * RHS
        for k in range(RHS):
            env.write_memory(desc.b_addr + BEAT * k, km.pack_b(rng.integers(-32768, 32768, 16)))
        descs.append(desc)
    return descs


@cocotb.test(timeout_time=stretched(1200), timeout_unit="us")
async def test_drain_time(dut):
    env = await start(dut, 106)
    rng = env.rng
    clients = await make_clients(env)
    allocators = [st.window_allocator(c) for c in CLIENTS]
    victim = clients[3]
    await env.client_write(3, km.IRQ_ENABLE, km.IRQ_DRAINED)
    env.monitor.trace = []
    low, high = st.window(3)

    def owned(kind, awid, address):
        return awid == 4 or (address is not None and low <= address < high)

    async def load(c):
        return await drive(clients[c], st.spd_jobs(env, rng, allocators[c], [16] * 44, 0x6000 + 0x100 * c))

    async def disable_and_drain():
        for desc in st.spd_jobs(env, rng, allocators[3], rng.integers(8, 17, 28), 0x6300):
            victim.post(desc)
        await victim.ring_doorbell()
        await victim.collect(STALL, keep=len(victim.pending) - 4)
        if await measure_drain(env, victim, owned, "factor jobs") is None:
            return False
        env.monitor.trace = None
        return await resume_after_drain(env, victim)

    async def body():
        results = await together(load(0), load(1), load(2), disable_and_drain())
        env.check(all(results), "batch stalled")
        await final_checks(env, clients, "drain time")

    await guarded(env, body(), 60000)


@cocotb.test(timeout_time=stretched(1500), timeout_unit="us")
async def test_drain_time_solve(dut):
    env = await start(dut, 112)
    rng = env.rng
    clients = await make_clients(env)
    allocators = [st.window_allocator(c) for c in CLIENTS]
    victim = clients[3]
    await env.client_write(3, km.IRQ_ENABLE, km.IRQ_DRAINED)
    env.monitor.trace = []
    low, high = st.window(3)
    load_jobs = 28
    records_at_drain = {}

    def owned(kind, awid, address):
        return awid == 4 or (address is not None and low <= address < high)

    async def load(c):
        return await drive(clients[c], solve_jobs(env, rng, allocators[c], load_jobs, 0x6400 + 0x100 * c))

    async def disable_and_drain():
        for desc in solve_jobs(env, rng, allocators[3], 20, 0x6700):
            victim.post(desc)
        await victim.ring_doorbell()
        await victim.collect(STALL, keep=len(victim.pending) - 4)
        drained = await measure_drain(env, victim, owned, f"order-16 solves of {RHS} right-hand sides")
        if drained is None:
            return False
        for c in (0, 1, 2):
            records_at_drain[c] = sum(1 for event in env.monitor.trace
                                      if event[1] == "aw" and event[2] == 1 + c and event[0] <= drained)
        env.monitor.trace = None
        return await resume_after_drain(env, victim)

    async def body():
        results = await together(load(0), load(1), load(2), disable_and_drain())
        env.check(all(results), "batch stalled")

        # the other clients must still have had work queued when the victim drained
        env.log.info(f"records of the loading clients at the drain: {records_at_drain}")
        for c, records in records_at_drain.items():
            env.check(records <= load_jobs - 8,
                      f"stimulus: client {c} had written {records} of {load_jobs} records when client 3 drained")
        await final_checks(env, clients, "drain time with solves")

    await guarded(env, body(), 80000)


@cocotb.test(timeout_time=stretched(1000), timeout_unit="us")
async def test_weight_change(dut):
    env = await start(dut, 107)
    rng = env.rng
    clients = await make_clients(env, weights=(4, 2, 1, 1))
    env.restrict_traffic()
    allocators = [st.window_allocator(c) for c in CLIENTS]
    batches = [drive(clients[c], st.spd_jobs(env, rng, allocators[c], rng.integers(1, 17, 28), 0x7000 + 0x100 * c))
               for c in CLIENTS]

    async def reweigh():
        for weights in ((1, 15, 3, 7), (8, 1, 1, 2), (15, 15, 15, 15), (1, 1, 1, 1)):
            await ClockCycles(dut.clk, 300)
            for c, weight in zip(CLIENTS, weights):
                await env.client_write(c, km.WEIGHT, weight, privileged=True)
                await env.client_write(c, km.WEIGHT, 16 - weight)
                await env.client_write(c, km.WEIGHT, 0, privileged=True)
                await env.client_read(c, km.WEIGHT)
        return True

    async def body():
        env.check(all(await together(reweigh(), *batches)), "batch stalled")
        await final_checks(env, clients, "weight change")

    await guarded(env, body(), 30000)


# ordering


@cocotb.test(timeout_time=stretched(1000), timeout_unit="us")
async def test_response_order(dut):
    env = await start(dut, 108)
    rng = env.rng
    env.memory.b_jitter = 200
    clients = await make_clients(env, sizes=(16, 24, 32, 12))
    env.restrict_traffic()
    env.monitor.trace = []
    allocators = [st.window_allocator(c) for c in CLIENTS]
    batches = []
    for c in CLIENTS:
        clients[c].poll_cycles = 4
        # data writes share one id, so the jitter slows them to about 300 cycles
        # and a long job can hold back its client's records past the usual budget
        jobs = st.spd_jobs(env, rng, allocators[c], rng.integers(1, 17, 30), 0x8000 + 0x100 * c)
        batches.append(drive(clients[c], jobs, budget=stretched(8000)))

    async def body():
        env.check(all(await together(*batches)), "batch stalled")

        # count responses that overtook an older write of another id
        overtaken = 0
        pending = deque()
        for event in env.monitor.trace:
            if event[1] == "aw":
                pending.append(event[2])
            elif event[1] == "b" and event[2] in pending:
                index = pending.index(event[2])
                overtaken += int(index > 0)
                del pending[index]
        records = sum(1 for event in env.monitor.trace if event[1] == "b" and event[2] > 0)
        env.log.info(f"{overtaken} write responses overtook an older write, {records} records")
        env.check(overtaken * 2 > records, f"only {overtaken} write responses returned out of order")
        env.monitor.trace = None
        await final_checks(env, clients, "response order")

    await guarded(env, body(), 40000)


# reset


@cocotb.test(timeout_time=stretched(1000), timeout_unit="us")
async def test_reset_busy(dut):
    env = await start(dut, 109)
    rng = env.rng
    clients = await make_clients(env)
    allocators = [st.window_allocator(c) for c in CLIENTS]

    async def body():
        for c in CLIENTS:
            for desc in st.spd_jobs(env, rng, allocators[c], rng.integers(4, 17, 20), 0x9000 + 0x100 * c):
                clients[c].post(desc)
            await clients[c].ring_doorbell()
        await clients[0].collect(STALL, keep=len(clients[0].pending) - 3)

        # bytes the interrupted jobs may have touched
        allowed = np.zeros(MEM_SIZE, dtype=bool)
        for client in clients:
            allowed[client.ring.base - MEM_BASE : client.ring.base - MEM_BASE + BEAT * client.ring.size] = True
            for _, _, _, job in client.pending:
                offset = job.desc.l_addr - MEM_BASE
                allowed[offset : offset + km.l_bytes(job.desc.order)] = True
        busy = sum(len(client.pending) for client in clients)

        window = st.window(2)[0] + 0x20
        await env.reset_in_traffic(
            lambda: env.regs.start_write(km.client_address(2, km.WIN_BASE), window, privileged=True)
        )
        for edge in range(2):
            await RisingEdge(dut.clk)
            for name in ("s_apb_pready", "m_axi_awvalid", "m_axi_arvalid", "m_axi_wvalid",
                         "m_axi_bready", "m_axi_rready"):
                env.check(value_of(getattr(dut, name)) == 0, f"{name} high on edge {edge + 1} after reset")
            env.check(value_of(dut.irq) == 0, f"irq high on edge {edge + 1} after reset")
        error, _ = await env.regs.finish()
        env.check(not error, "first write after reset refused")
        env.check(not env.model.write(km.client_address(2, km.WIN_BASE), window, privileged=True),
                  "model refused the first write")
        await ClockCycles(dut.clk, 2)
        await read_all(env, "after reset: ")
        env.log.info(f"reset with {busy} jobs outstanding")

        seen = np.frombuffer(bytes(env.memory.data), dtype=np.uint8)
        expected = np.frombuffer(bytes(env.expected), dtype=np.uint8)
        changed = np.nonzero((seen != expected) & ~allowed)[0]
        env.check(len(changed) == 0, f"reset: {len(changed)} bytes changed outside live jobs, first at "
                  f"{[hex(MEM_BASE + int(o)) for o in changed[:4]]}")
        env.accept_memory()
        env.job_ranges.clear()

        # clean batch on all four clients
        fresh = await make_clients(env, weights=(2, 1, 3, 1))
        env.restrict_traffic()
        batches = [drive(fresh[c], st.spd_jobs(env, rng, allocators[c], rng.integers(1, 17, 16), 0x9800 + 0x100 * c))
                   for c in CLIENTS]
        env.check(all(await together(*batches)), "batch after reset stalled")
        await final_checks(env, fresh, "after reset")

    await guarded(env, body(), 30000)


# job tags


@cocotb.test(timeout_time=stretched(1500), timeout_unit="us")
async def test_job_tags(dut):
    env = await start(dut, 110)
    rng = env.rng
    clients = await make_clients(env, sizes=(64, 64, 8, 8), weights=(4, 4, 1, 1))
    allocators = [st.window_allocator(c) for c in CLIENTS]
    safety = clients[3]
    low_limit = safety.ring.entry_address(safety.ring.size)
    env.monitor.trace = []
    starts = {}

    def first_event(kind, key, after):
        for event in env.monitor.trace:
            if event[0] >= after and event[1] == kind and key(event):
                return event[0]
        return None

    async def safety_job(tag):
        desc = st.spd_jobs(env, rng, allocators[3], [16], tag)[0]
        safety.post(desc)
        entry = safety.ring.entry_address(safety.pending[-1][0])
        await safety.ring_doorbell()
        posted = cycle_now()
        await safety.collect(STALL)
        read = first_event("ar", lambda e: e[3] == desc.a_addr, posted)
        done = first_event("b", lambda e: e[2] == 4 and e[3] == entry, posted)
        if read is None or done is None:
            env.error(f"safety job 0x{tag:04x}: A read at {read}, record response at {done}")
            return None, None, posted, None
        return read - posted, done - posted, posted, done

    async def body():
        dispatch_idle, idle, _, _ = await safety_job(0xA000)

        # backlog behind a held long job
        long_jobs = {}
        for c in (0, 1):
            descs = st.spd_jobs(env, rng, allocators[c], [16] + [1] * 56, 0xA100 + 0x100 * c)
            long_jobs[c] = descs[0]
            env.memory.delay_reads(descs[0].a_addr, descs[0].a_addr + km.a_bytes(16), 3000)
            for desc in descs:
                clients[c].post(desc)
            starts[c] = {desc.a_addr for desc in descs}
            await clients[c].ring_doorbell()
        await ClockCycles(dut.clk, 1000)
        dispatch_busy, busy, posted, done = await safety_job(0xA001)

        held = {}
        for c in (0, 1):
            record = first_event("aw", lambda e, c=c: e[2] == 1 + c, 0)
            env.check(done is not None and (record is None or done < record),
                      f"safety record at cycle {done}, client {c} first record at {record}")
            held[c] = sum(1 for e in env.monitor.trace if e[1] == "ar" and e[3] in starts[c]
                          and (record is None or e[0] < record))
        arrivals = [first_event("r", lambda e, a=desc.a_addr: e[3] == a, 0) for desc in long_jobs.values()]
        arrival = min(a for a in arrivals if a is not None) - posted if any(arrivals) else None
        fetch = first_event("r", lambda e: e[3] is not None and safety.ring.base <= e[3] < low_limit, posted)
        overtaken = sum(1 for e in env.monitor.trace if e[1] == "ar" and posted <= e[0] < posted + dispatch_busy
                        and (e[3] in starts[0] or e[3] in starts[1]))
        env.log.info(f"after the safety doorbell: descriptor fetched at {fetch - posted if fetch else None}, "
                     f"long jobs' A data at {arrival}, {overtaken} jobs of clients 0 and 1 dispatched "
                     f"before the safety job")
        env.log.info(f"safety client: dispatch {dispatch_idle} cycles idle, {dispatch_busy} behind the backlog; "
                     f"record {idle} cycles idle, {busy} behind the backlog ({busy / idle:.2f} times)")
        env.log.info(f"jobs dispatched behind the long job: client 0 {held[0]}, client 1 {held[1]}")
        env.check(held[0] + held[1] >= 40, f"backlog held only {held[0] + held[1]} tags")

        # counting from A read to record write can only undercount the tags
        # held, and with clients 2 and 3 idle at the doorbell four must be free
        in_use = {c: 0 for c in (0, 1)}
        peak = dict(in_use)
        at_doorbell = None
        owner = {a: c for c in starts for a in starts[c]}
        for event in env.monitor.trace:
            if at_doorbell is None and event[0] >= posted:
                at_doorbell = dict(in_use)
            if event[1] == "ar" and event[3] in owner:
                in_use[owner[event[3]]] += 1
            elif event[1] == "aw" and event[2] in (1, 2):
                in_use[event[2] - 1] -= 1
            for c in in_use:
                peak[c] = max(peak[c], in_use[c])
        env.log.info(f"tags seen: peak {peak}, at the safety doorbell {at_doorbell}")
        env.check(max(peak.values()) <= 40, f"peak tags per client {peak}")
        env.check(sum(at_doorbell.values()) <= 44,
                  f"clients 0 and 1 held {sum(at_doorbell.values())} tags with two idle clients")

        env.monitor.trace = None
        ok = await together(clients[0].collect(STALL), clients[1].collect(STALL))
        env.check(all(ok), "backlog stalled")
        await final_checks(env, clients, "job tags")

    await guarded(env, body(), 40000)


@cocotb.test(timeout_time=stretched(1500), timeout_unit="us")
async def test_tag_limit(dut):
    env = await start(dut, 113)
    rng = env.rng
    clients = await make_clients(env, sizes=(64, 8, 8, 8))
    allocators = [st.window_allocator(c) for c in CLIENTS]
    env.monitor.trace = []

    async def body():
        # a first job whose A arrives late holds back every record of client 0
        delay = stretched(3000)
        descs = st.spd_jobs(env, rng, allocators[0], [16] + [1] * 56, 0xB000)
        first = descs[0]
        env.memory.delay_reads(first.a_addr, first.a_addr + km.a_bytes(16), delay)
        for desc in descs:
            clients[0].post(desc)
        await clients[0].ring_doorbell()
        posted = cycle_now()

        # another client is served while client 0 is at its limit
        await ClockCycles(dut.clk, delay // 2)
        other = st.spd_jobs(env, rng, allocators[1], [8], 0xB100)[0]
        clients[1].post(other)
        await clients[1].ring_doorbell()
        env.check(await clients[1].collect(STALL), "client 1 not served beside the held tags")
        await ClockCycles(dut.clk, max(1, posted + delay - stretched(200) - cycle_now()))

        # tags of client 0 in use: every job whose A was read, none of its records written
        starts = {desc.a_addr for desc in descs}
        dispatched = sum(1 for e in env.monitor.trace if e[1] == "ar" and e[3] in starts)
        records = sum(1 for e in env.monitor.trace if e[1] == "aw" and e[2] == 1)
        client_one = [e[0] for e in env.monitor.trace if e[1] == "b" and e[2] == 2]
        env.log.info(f"client 0 before its first A data: {dispatched} jobs dispatched, {records} records; "
                     f"client 1 record response at {client_one[0] - posted if client_one else None}")
        env.check(records == 0, f"client 0 wrote {records} records before its first job could finish")
        env.check(dispatched == MAX_TAGS_PER_CLIENT,
                  f"client 0 dispatched {dispatched} jobs, its tag limit is {MAX_TAGS_PER_CLIENT}")

        env.monitor.trace = None
        env.check(await clients[0].collect(delay + STALL), "client 0 stalled after the late read")
        await final_checks(env, clients, "tag limit")

    await guarded(env, body(), 40000)


# register access


@cocotb.test(timeout_time=stretched(1500), timeout_unit="us")
async def test_register_access(dut):
    env = await start(dut, 111)
    rng = env.rng
    clients = await make_clients(env, sizes=(16, 16, 16, 16))
    allocators = [st.window_allocator(c) for c in CLIENTS]

    async def refused_while_busy(c, label):
        client = clients[c]
        base, limit = st.window(c)
        for privileged in (False, True):
            await env.client_write(c, km.RING_BASE, client.ring.base, privileged=privileged)
            await env.client_write(c, km.RING_SIZE, 8, privileged=privileged)
            await env.client_write(c, km.WIN_BASE, base, privileged=privileged)
            await env.client_write(c, km.WIN_LIMIT, limit - 0x1000, privileged=privileged)
        await env.client_write(c, km.CTRL, 1)
        await env.client_write(c, km.TAIL, client.tail)
        await env.client_write(c, km.TAIL, client.ring.size)
        for offset in km.CLIENT_REGISTERS.values():
            await env.read_reg(km.client_address(c, offset), label=label)

    async def body():
        for c in CLIENTS:
            client = clients[c]
            base, limit = st.window(c)

            # enabled with a job held in memory
            descs = st.spd_jobs(env, rng, allocators[c], [16, 3, 5], 0xB000 + 0x100 * c)
            env.memory.delay_reads(descs[0].a_addr, descs[0].a_addr + BEAT, 1200)
            for desc in descs:
                client.post(desc)
            await client.ring_doorbell()
            await ClockCycles(dut.clk, 150)
            await refused_while_busy(c, f"client {c} enabled: ")
            await env.client_write(c, km.WEIGHT, 5)
            await env.client_write(c, km.WEIGHT, 5, privileged=True)
            await env.client_write(c, km.WEIGHT, 15, privileged=True)

            # disabled but not drained
            await env.client_write(c, km.CTRL, 0)
            status = await env.client_read(c, km.STATUS)
            env.check(status == 0, f"client {c}: STATUS 0x{status:x} right after the disable")
            await refused_while_busy(c, f"client {c} draining: ")

            # drained
            if await env.wait_drained(c):
                env.model.became_drained(c)
            await client.sync_head()
            env.check(not client.pending, f"client {c}: {len(client.pending)} jobs not run before the drain")
            await env.client_write(c, km.WIN_LIMIT, limit - 0x1000)
            await env.client_write(c, km.WIN_BASE, base + 0x20)
            await env.client_write(c, km.WIN_LIMIT, limit - 0x1000, privileged=True)
            await env.client_write(c, km.WIN_BASE, base + 0x20, privileged=True)
            await env.client_write(c, km.CTRL, 1)
            await env.client_write(c, km.WIN_BASE, base, privileged=True)
            await env.client_write(c, km.RING_BASE, client.ring.base)
            await client.resize(8)
            client.win_limit = limit - 0x1000
            env.windows[c] = (base, client.win_limit)
            await env.client_write(c, km.TAIL, 9)
            await env.client_write(c, km.WEIGHT, 1, privileged=True)
            await read_all(env, f"client {c} drained: ")

            # enable again on the new ring and window
            await client.enable()
            descs = st.spd_jobs(env, rng, allocators[c], rng.integers(1, 17, 10), 0xB080 + 0x100 * c)
            env.check(await drive(client, descs), f"client {c}: batch stalled")
        await final_checks(env, clients, "register access")

    await guarded(env, body(), 40000)


# stop while a descriptor read waits for a read id

WAITING_ENTRIES = 10
LOAD_DEPTH = 16
SLOW_READS = 250
FAST_READS = 3
PILE_UP = 400
DRAIN_SLACK = 8
DISABLE_OFFSETS = (0, 1, 2, 3, 5, 8, 12, 16, 24)
HALT_OFFSETS = (0, 1, 2, 3, 5, 8, 12, 16, 23)
RECORD_HOLD = 1500


class Request:
    def __init__(self, ident, address, length, offered):
        self.ident = ident
        self.address = address
        self.length = length
        self.offered = offered
        self.accepted = None
        self.finished = None
        self.response = None


class PortLog:
    """Edges of every AR offer and handshake, last R beat, AW and B handshake, and rise of irq_o[0].

    A read is offered at the first edge at which ARVALID is sampled high.
    """

    def __init__(self, env):
        self.dut = env.dut
        self.reads = []
        self.open_reads = {}
        self.offer = None
        self.writes = []
        self.open_writes = deque()
        self.irq_rises = []
        self.irq = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if value_of(dut.rst_ni) != 1:
                continue
            now = cycle_now()
            if value_of(dut.m_axi_rvalid) == 1 and value_of(dut.m_axi_rready) == 1 and value_of(dut.m_axi_rlast) == 1:
                request = self.open_reads.pop(value_of(dut.m_axi_rid), None)
                if request is not None:
                    request.finished = now
            self._sample_ar(now)
            if value_of(dut.m_axi_awvalid) == 1 and value_of(dut.m_axi_awready) == 1:
                request = Request(value_of(dut.m_axi_awid), value_of(dut.m_axi_awaddr), 0, now)
                request.accepted = now
                self.writes.append(request)
                self.open_writes.append(request)
            if value_of(dut.m_axi_bvalid) == 1 and value_of(dut.m_axi_bready) == 1:
                bid = value_of(dut.m_axi_bid)
                for request in self.open_writes:
                    if request.ident == bid:
                        request.finished = now
                        request.response = value_of(dut.m_axi_bresp)
                        self.open_writes.remove(request)
                        break
            irq = (value_of(dut.irq) or 0) & 1
            if irq and not self.irq:
                self.irq_rises.append(now)
            self.irq = irq

    def _sample_ar(self, now):
        dut = self.dut
        if value_of(dut.m_axi_arvalid) != 1:
            self.offer = None
            return
        if self.offer is None:
            self.offer = Request(value_of(dut.m_axi_arid), value_of(dut.m_axi_araddr), value_of(dut.m_axi_arlen), now)
            self.reads.append(self.offer)
        if value_of(dut.m_axi_arready) == 1:
            self.offer.accepted = now
            self.open_reads[self.offer.ident] = self.offer
            self.offer = None

    def reads_open_at(self, edge):
        return sum(1 for r in self.reads if r.accepted is not None and r.accepted <= edge
                   and (r.finished is None or r.finished > edge))


def entries_of(read, ring):
    first = (read.address - ring.base) // BEAT
    return [first + beat for beat in range(read.length + 1)]


async def keep_loaded(env, client, allocator, tag, stop):
    """Keep LOAD_DEPTH order-16 jobs queued until stop is set, then collect the rest."""
    while not stop.is_set():
        count = LOAD_DEPTH - len(client.pending)
        if count > 0:
            for desc in st.spd_jobs(env, env.rng, allocator, [16] * count, tag):
                client.post(desc)
            tag += count
            await client.ring_doorbell()
        if not await client.collect(STALL, keep=LOAD_DEPTH - 1):
            return False
    return await client.collect(STALL)


def start_access(env, client, offset, data):
    address = km.client_address(client, offset)
    env.regs.start_write(address, data)
    return env.model.write(address, data)


async def stop_with_fetch_waiting(dut, seed, offset, halt):
    env = await start(dut, seed)
    rng = env.rng
    clients = await make_clients(env, sizes=(64, 64, 64, 64))
    victim = clients[0]
    ring = victim.ring
    ring_end = ring.entry_address(ring.size)
    low, high = st.window(0)
    await env.client_write(0, km.IRQ_ENABLE, km.IRQ_DRAINED)
    env.restrict_traffic()
    allocators = [st.window_allocator(c) for c in CLIENTS]
    label = f"{'halt' if halt else 'disable'} at {offset}"

    # client 0 is answered after a few cycles, hence the negative delay
    memory = env.memory
    memory.delay_reads(low, high, FAST_READS - LATENCY)
    for c in (1, 2, 3):
        memory.delay_reads(*st.window(c), SLOW_READS - LATENCY)
    memory.b_latency = 0
    memory.respond_next_cycle = True
    log = PortLog(env)
    stop_loads = Event()
    loads = [cocotb.start_soon(keep_loaded(env, clients[c], allocators[c], 0xC000 + 0x1000 * c, stop_loads))
             for c in (1, 2, 3)]

    # added to the read delay of clients 1 to 3 around the stop, so their reads hold every read id
    pile_up = (st.window(1)[0], st.window(3)[1], PILE_UP)

    def owned(request, is_read):
        if is_read:
            return low <= request.address < high
        return request.ident == 1 or low <= request.address < high

    async def wait_for(condition, budget, message):
        start_cycle = cycle_now()
        while not condition():
            if cycle_now() - start_cycle > budget:
                env.error(f"{label}: {message} after {budget} cycles")
                env.finish()
            await RisingEdge(dut.clk)

    async def body():
        # entry 0 runs alone, and in the halt variant its record response is held and fails
        entry = ring.entry_address(0)
        if halt:
            rule = memory.fail_writes(entry, entry + BEAT, SLVERR, awid=1, count=1)
            release = cycle_now() + RECORD_HOLD
            memory.hold_responses(1, release)
        victim.post(st.spd_jobs(env, rng, allocators[0], [2], 0xC000)[0])
        await victim.ring_doorbell()
        if halt:
            await wait_for(lambda: any(w.ident == 1 and w.address == entry for w in log.writes),
                           RECORD_HOLD - 2 * PILE_UP, "record of entry 0 not written")
            await ClockCycles(dut.clk, release - PILE_UP - cycle_now())
        else:
            env.check(await victim.collect(STALL), f"{label}: entry 0 not completed")
        memory.read_delays.append(pile_up)

        for desc in st.spd_jobs(env, rng, allocators[0], rng.integers(2, 9, WAITING_ENTRIES), 0xC001):
            victim.post(desc)
        waiting = [(index, job.desc) for index, _, _, job in victim.pending if index > 0]

        # TAIL and the stop
        if not halt:
            await wait_for(lambda: len(log.open_reads) == MAX_READS, STALL, "read ids never all in use")
        async with env.regs.lock:
            if halt:
                # the held response is sampled one edge after release, the TAIL write two edges after it starts
                env.check(cycle_now() < release - offset - 2,
                          f"{label}: stimulus: register port busy when the TAIL write was due")
                await ClockCycles(dut.clk, max(1, release - offset - 2 - cycle_now()))
            refused = start_access(env, 0, km.TAIL, victim.tail)
            if not halt and offset == 0:
                refused_stop = start_access(env, 0, km.CTRL, 0)
            error, _ = await env.regs.finish()
            tail_edge = cycle_now()
            env.check(bool(error) == refused, f"{label}: TAIL write pslverr {error}")
            if not halt:
                if offset:
                    await ClockCycles(dut.clk, offset)
                    refused_stop = start_access(env, 0, km.CTRL, 0)
                error, _ = await env.regs.finish()
                stop_edge = cycle_now()
                env.check(bool(error) == refused_stop, f"{label}: CTRL write pslverr {error}")
            await env.regs.host.wait()

        if halt:
            def failed_record():
                return next((w for w in log.writes if w.ident == 1 and w.address == entry and w.finished), None)

            await wait_for(lambda: failed_record() is not None, RECORD_HOLD, "record response of entry 0 missing")
            memory.b_holds.pop(1, None)
            record = failed_record()
            env.check(record.response == SLVERR and rule["hits"] == [entry],
                      f"{label}: record of entry 0 answered {record.response}, rule hits {rule['hits']}")
            stop_edge = record.finished + 1
            env.model.halt(0, km.HALT_RECORD_WRITE, 0)
        memory.read_delays.remove(pile_up)

        # STATUS until drained
        expected = HALTED | km.HALT_RECORD_WRITE << 4 if halt else 0
        while True:
            status = await env.client_read(0, km.STATUS, check=False)
            env.check(status & ~DRAINED == expected,
                      f"{label}: STATUS 0x{status:x} at cycle {cycle_now()}, expected 0x{expected:x} until drained")
            drained = next((rise for rise in log.irq_rises if rise > tail_edge), None)
            if status & DRAINED and drained is not None:
                break
            if cycle_now() - stop_edge > stretched(4000):
                env.error(f"{label}: not drained {cycle_now() - stop_edge} cycles after the stop, STATUS 0x{status:x}")
                env.finish()
        env.model.became_drained(0)
        await ClockCycles(dut.clk, 32)
        cut = cycle_now()

        # every read id was in use from the TAIL write to the stop
        busy = min(log.reads_open_at(edge) for edge in range(tail_edge, stop_edge + 1))
        env.check(busy == MAX_READS, f"{label}: stimulus: only {busy} reads outstanding between the TAIL write "
                  f"at cycle {tail_edge} and the stop edge {stop_edge}")

        # no descriptor read of client 0 rises after the stop edge
        descriptor_reads = [r for r in log.reads if ring.base <= r.address < ring_end and r.offered > tail_edge]
        late = [r for r in descriptor_reads if r.offered >= stop_edge + 2]
        for read in late[:4]:
            env.error(f"{label}: descriptor read of entries {entries_of(read, ring)} offered on AR at cycle "
                      f"{read.offered}, {read.offered - stop_edge} cycles after the stop edge {stop_edge}")

        # DRAINED once the last request of client 0 that may still run has ended
        quiet = stop_edge
        for requests, is_read in ((log.reads, True), (log.writes, False)):
            for request in requests:
                if not owned(request, is_read) or request in late or request.offered > drained:
                    continue
                if request.finished is None or request.finished > drained:
                    env.error(f"{label}: DRAINED at cycle {drained} with {'read' if is_read else 'write'} "
                              f"0x{request.address:08x} outstanding since cycle {request.offered}")
                else:
                    quiet = max(quiet, request.finished)
        env.check(drained - quiet <= DRAIN_SLACK,
                  f"{label}: DRAINED at cycle {drained}, {drained - quiet} cycles after the last request of "
                  f"client 0 ended at cycle {quiet} (stop edge {stop_edge})")

        # only descriptors whose read ended before the stop may have run
        arrived = set()
        for read in descriptor_reads:
            if read.finished is not None and read.finished < stop_edge:
                arrived.update(entries_of(read, ring))
        executed = set()
        for index, desc in waiting:
            a_end = desc.a_addr + km.round_up(km.a_bytes(desc.order), BEAT)
            if any(desc.a_addr <= r.address < a_end and r.offered <= cut for r in log.reads):
                executed.add(index)
            if any(w.ident == 1 and w.address == ring.entry_address(index) for w in log.writes):
                executed.add(index)
        env.check(executed <= arrived, f"{label}: entries {sorted(executed - arrived)} ran although their "
                  f"descriptors arrived after the stop")
        env.check(executed == set(range(1, 1 + len(executed))), f"{label}: entries {sorted(executed)} ran out of order")
        head = await victim.sync_head()
        env.check(head == 1 + len(executed), f"{label}: HEAD {head} after the drain, {len(executed)} entries ran")
        check_untouched(env, victim, label)
        for register in km.CLIENT_REGISTERS.values():
            await env.read_reg(km.client_address(0, register), label=f"{label} drained: ")
        env.check_irq(f"{label} drained: ")
        env.log.info(f"{label}: TAIL write at cycle {tail_edge}, stop edge {stop_edge} ({stop_edge - tail_edge} "
                     f"later) with {busy} reads outstanding, {len(descriptor_reads) - len(late)} descriptor reads of "
                     f"client 0 up to the stop and {len(late)} after it, DRAINED at {drained}, {drained - quiet} "
                     f"cycles after the last request of client 0 ended, HEAD {head}")

        # enabled again, fetching resumes at HEAD
        stop_loads.set()
        await env.client_write(0, km.IRQ_STATUS, km.IRQ_DONE | km.IRQ_ERROR | km.IRQ_DRAINED)
        enabled = cycle_now()
        await victim.enable()
        env.check(await victim.collect(stretched(6000)), f"{label}: entries after the enable not completed")
        resumed = [r for r in log.reads if ring.base <= r.address < ring_end and r.offered > enabled]
        env.check(resumed and resumed[0].address == ring.entry_address(head),
                  f"{label}: first descriptor read after the enable at "
                  f"{[hex(r.address) for r in resumed[:1]]}, expected entry {head}")
        for read in resumed:
            env.check(read.address >= ring.entry_address(head),
                      f"{label}: entry {(read.address - ring.base) // BEAT} read again after the enable")

        env.check(all([await task for task in loads]), f"{label}: loaded clients stalled")
        await final_checks(env, clients, label)

    await guarded(env, body(), 30000)


@cocotb.test(timeout_time=stretched(300), timeout_unit="us")
@cocotb.parametrize(offset=DISABLE_OFFSETS)
async def test_disable_with_fetch_waiting(dut, offset):
    await stop_with_fetch_waiting(dut, 114, offset, halt=False)


@cocotb.test(timeout_time=stretched(300), timeout_unit="us")
@cocotb.parametrize(offset=HALT_OFFSETS)
async def test_halt_with_fetch_waiting(dut, offset):
    await stop_with_fetch_waiting(dut, 115, offset, halt=True)
