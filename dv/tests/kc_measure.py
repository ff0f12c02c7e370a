import bisect
import logging
import random
from collections import deque, namedtuple

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Lock, RisingEdge

import kc_model as km
import kc_stimulus as st
from kc_env import DOT_UNITS, JOB_STRIDE, L_OFFSET, MEM_BASE, MEM_SIZE, RING_AREA, cycle_now, stretched, value_of

SLOT_START_SLOT = 48
SLOT_START_CLIENT = 40
ISSUE_SLOT = 13
SLOT_MASK = 0xF
CLIENT_MASK = 0x3
QR_SLOTS = 16

# field offsets of kc_qr_issue_t and kc_qr_bind_t
QR_ISSUE_BITS = 28
QR_ISSUE_SLOT = 20
QR_BIND_BITS = 139
QR_BIND_SLOT = 135
QR_BIND_CLIENT = 127

COMPACT_RING_AREA = 0x2000
COMPACT_STRIDE = 0x280
COMPACT_L_OFFSET = 0x120

log = logging.getLogger("cocotb.kc_measure")


def at_count(name):
    """Name of a figure, with the dot-unit count when it is not the full one."""
    if DOT_UNITS == km.DOT_UNITS:
        return name
    return f"{name} at {DOT_UNITS} dot unit{'s' if DOT_UNITS > 1 else ''}"


def figure(name, value, target=None, unit=""):
    unit = f" {unit}" if unit else ""
    goal = "no target" if target is None else f"target {target}{unit}"
    log.info(f"FIGURE {name}: {value}{unit}, {goal}")


def steady_memory(env):
    memory = env.memory
    for channel in (memory.aw, memory.w, memory.b, memory.ar, memory.r):
        channel.clear_pause_generator()
        channel.pause = False


def burst_pauses(seed, stall_range, run_range):
    rng = random.Random(seed)
    while True:
        for _ in range(rng.randint(*run_range)):
            yield False
        for _ in range(rng.randint(*stall_range)):
            yield True


class SlotPool:
    def __init__(self, base=RING_AREA, stride=JOB_STRIDE, l_offset=L_OFFSET):
        self.base = MEM_BASE + base
        self.stride = stride
        self.l_offset = l_offset
        self.free = deque(range((MEM_SIZE - base) // stride))
        self.taken = {}

    def take(self):
        if not self.free:
            raise RuntimeError("no free job buffer")
        index = self.free.popleft()
        a_addr = self.base + self.stride * index
        self.taken[a_addr] = index
        return a_addr, a_addr + self.l_offset

    def release(self, a_addr):
        index = self.taken.pop(a_addr, None)
        if index is not None:
            self.free.append(index)

    def place(self, env, a, frac, tag):
        a_addr, l_addr = self.take()
        env.write_memory(a_addr, km.pack_a(a, a.shape[0]))
        return km.Descriptor(order=a.shape[0], afrac=frac, user_tag=tag, a_addr=a_addr, l_addr=l_addr)


def compact_pool():
    """Job buffers of 640 bytes above 8 KiB of ring space.

    An order-16 A is read as 288 bytes and its L with the reciprocals takes
    352, so 396 jobs fit, enough for four full rings of 64 entries.
    """
    return SlotPool(base=COMPACT_RING_AREA, stride=COMPACT_STRIDE, l_offset=COMPACT_L_OFFSET)


class Series:
    def __init__(self):
        self.cycles = []

    def add(self, cycle):
        self.cycles.append(cycle)

    def count(self, start, end):
        return bisect.bisect_left(self.cycles, end) - bisect.bisect_left(self.cycles, start)


def bit(signal):
    return value_of(signal) == 1


class Handles:
    def __init__(self, parent, *names):
        for name in names:
            setattr(self, name, getattr(parent, name))


# issue and slot-start nets of a block, with the lowest bit of the slot and client fields
Points = namedtuple("Points", "issue_valid issue issue_slot start_valid start_ready start start_slot start_client")


def chol_points(core):
    return Points(core.issue_valid, core.issue, ISSUE_SLOT, core.slot_start_valid, core.slot_start_ready,
                  core.slot_start, SLOT_START_SLOT, SLOT_START_CLIENT)


def qr_points(core):
    """The sequencer's registered issue and the scheduler's bind pulse, which has no ready."""
    sequencer, scheduler = core.u_seq, core.u_sched
    for handle, width in ((sequencer.issue_o, QR_ISSUE_BITS), (scheduler.bind_o, QR_BIND_BITS)):
        if len(handle) != width:
            raise ValueError(f"{handle._path} has {len(handle)} bits, the probe expects {width}")
    return Points(sequencer.issue_valid_o, sequencer.issue_o, QR_ISSUE_SLOT, scheduler.bind_valid_o, None,
                  scheduler.bind_o, QR_BIND_SLOT, QR_BIND_CLIENT)


# nets of the QR scheduler and sequencer that the sharing figures read, with their widths
QR_SHARE_NETS = (("u_sched", "work", 4), ("u_sched", "tag_ok", 4), ("u_seq", "bound", 16), ("u_seq", "cand", 16),
                 ("u_seq", "slot_client", 32))


class QrShareProbe:
    """Per client, the cycles in which a job waited for dispatch without a free tag, and those in which the
    client held a bound slot but none of its slots had an operation ready."""

    def __init__(self, env):
        self.env = env
        core = env.dut.u_kc_qr
        self.nets = []
        for unit, name, width in QR_SHARE_NETS:
            handle = getattr(getattr(core, unit), name)
            if len(handle) != width:
                raise ValueError(f"{handle._path} has {len(handle)} bits, the probe expects {width}")
            self.nets.append(handle)
        self.tag_waits = [Series() for _ in range(km.NUM_CLIENTS)]
        self.unready = [Series() for _ in range(km.NUM_CLIENTS)]
        self.unknown = Series()
        self.masks = {}
        cocotb.start_soon(self._run())

    def client_masks(self, bound, slot_client):
        """Bound slots of each client as a bit mask over the slots."""
        key = (bound, slot_client)
        masks = self.masks.get(key)
        if masks is None:
            masks = [0] * km.NUM_CLIENTS
            for slot in range(QR_SLOTS):
                if bound >> slot & 1:
                    masks[slot_client >> 2 * slot & CLIENT_MASK] |= 1 << slot
            self.masks[key] = masks
        return masks

    async def _run(self):
        dut = self.env.dut
        work, tag_ok, bound, cand, slot_client = self.nets
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            if value_of(dut.rst_ni) != 1:
                continue
            now = cycle_now()
            values = [value_of(net) for net in (work, tag_ok, bound, cand, slot_client)]
            if None in values:
                self.unknown.add(now)
                continue
            work_now, tag_now, bound_now, cand_now, owners = values

            # a job at the queue head with no tag to take
            starved = work_now & ~tag_now
            for c in range(km.NUM_CLIENTS):
                if starved >> c & 1:
                    self.tag_waits[c].add(now)

            # bound slots, none with an operation ready
            if bound_now:
                for c, mask in enumerate(self.client_masks(bound_now, owners)):
                    if mask and not mask & cand_now:
                        self.unready[c].add(now)

    def tag_wait(self, client, start, end):
        return self.tag_waits[client].count(start, end)

    def no_ready(self, client, start, end):
        return self.unready[client].count(start, end)

    def report(self, clients, start, end, label):
        """Print both counts of every client and fail on a tag wait or an unknown net."""
        unknown = self.unknown.count(start, end)
        self.env.check(unknown == 0, f"{label}: the sharing nets were unknown in {unknown} cycles")
        for client in clients:
            c = client.index
            waits = self.tag_wait(c, start, end)
            figure(f"QR {label}, client {c} cycles with a job waiting for dispatch and no free tag",
                   f"{waits} of {end - start}", 0)
            figure(f"QR {label}, client {c} cycles holding a bound slot with no operation ready",
                   f"{self.no_ready(c, start, end)} of {end - start}")
            self.env.check(waits == 0, f"{label}: client {c} had a job waiting for dispatch and no free tag "
                           f"in {waits} cycles")


class Probe:
    def __init__(self, env, units=True, points=None):
        self.env = env
        self.units = units
        self.dut = env.dut
        self.core = env.dut.u_kc_chol if units or points is None else None
        self.points = points or chol_points(self.core)
        self.series = {name: Series() for name in ("rd", "scale", "root", "issue", "r", "w", "w_stall", "aw")}
        self.slot_client = {}
        self.issues = [Series() for _ in range(km.NUM_CLIENTS)]
        self.starts = [Series() for _ in range(km.NUM_CLIENTS)]
        self.outstanding = 0
        self.outstanding_steps = [(0, 0)]
        self.aw_log = []
        self.w_log = []
        self.paired = 0
        self.record_counts = [0] * km.NUM_CLIENTS
        self.record_beats = {}
        self.tail_writes = []
        self.tail_addresses = {km.client_address(c, km.TAIL): c for c in range(km.NUM_CLIENTS)}
        cocotb.start_soon(self._run())

    def _pair_writes(self):
        # writes are single beats and AXI4 W carries no ID, so the nth data
        # beat belongs to the nth write address, whichever came first
        while self.paired < min(len(self.aw_log), len(self.w_log)):
            awid, address, _ = self.aw_log[self.paired]
            client = awid - 1
            if 0 <= client < km.NUM_CLIENTS:
                self.record_counts[client] += 1
                self.record_beats.setdefault((client, address), []).append(self.w_log[self.paired])
            self.paired += 1

    async def _run(self):
        # handles are looked up once, the loop runs on every clock
        dut = Handles(self.dut, "rst_ni", "m_axi_rvalid", "m_axi_rready", "m_axi_awvalid",
                      "m_axi_awready", "m_axi_awid", "m_axi_awaddr", "m_axi_wvalid", "m_axi_wready",
                      "m_axi_bvalid", "m_axi_bready", "s_apb_psel", "s_apb_penable", "s_apb_pready",
                      "s_apb_pwrite", "s_apb_pslverr", "s_apb_paddr", "s_apb_pwdata")
        core = Handles(self.core, "rd_valid", "scale_valid", "root_req_valid") if self.units else None
        points = self.points
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            if value_of(dut.rst_ni) != 1:
                continue
            now = cycle_now()
            series = self.series

            # observation nets
            if self.units:
                if bit(core.rd_valid):
                    series["rd"].add(now)
                if bit(core.scale_valid):
                    series["scale"].add(now)
                if bit(core.root_req_valid):
                    series["root"].add(now)
            if bit(points.issue_valid):
                series["issue"].add(now)
                slot = (value_of(points.issue) or 0) >> points.issue_slot & SLOT_MASK
                client = self.slot_client.get(slot)
                if client is None:
                    self.env.error(f"issue of slot {slot} that never started")
                else:
                    self.issues[client].add(now)
            if bit(points.start_valid) and (points.start_ready is None or bit(points.start_ready)):
                packed = value_of(points.start) or 0
                client = packed >> points.start_client & CLIENT_MASK
                self.slot_client[packed >> points.start_slot & SLOT_MASK] = client
                self.starts[client].add(now)

            # axi handshakes
            if self.units and bit(dut.m_axi_rvalid) and bit(dut.m_axi_rready):
                series["r"].add(now)
            written = False
            if bit(dut.m_axi_awvalid) and bit(dut.m_axi_awready):
                series["aw"].add(now)
                self.aw_log.append((value_of(dut.m_axi_awid), value_of(dut.m_axi_awaddr), now))
                self.outstanding += 1
                written = True
            if bit(dut.m_axi_wvalid):
                if bit(dut.m_axi_wready):
                    series["w"].add(now)
                    self.w_log.append(now)
                    written = True
                else:
                    series["w_stall"].add(now)
            if bit(dut.m_axi_bvalid) and bit(dut.m_axi_bready):
                self.outstanding -= 1
                written = True
            if written:
                self._pair_writes()
                if self.outstanding != self.outstanding_steps[-1][1]:
                    self.outstanding_steps.append((now, self.outstanding))

            # doorbells
            if (bit(dut.s_apb_psel) and bit(dut.s_apb_penable) and bit(dut.s_apb_pready)
                    and bit(dut.s_apb_pwrite) and not bit(dut.s_apb_pslverr)):
                client = self.tail_addresses.get(value_of(dut.s_apb_paddr))
                if client is not None:
                    self.tail_writes.append((now, client, value_of(dut.s_apb_pwdata)))

    def count(self, name, start, end):
        return self.series[name].count(start, end)

    def utilisation(self, name, start, end):
        return self.count(name, start, end) / max(end - start, 1)

    def peak_outstanding(self, start, end):
        peak = 0
        level = 0
        for cycle, value in self.outstanding_steps:
            if cycle >= end:
                break
            if cycle < start:
                level = value
                continue
            peak = max(peak, value)
        return max(peak, level)

    def last_tail_write(self, client):
        for cycle, index, _ in reversed(self.tail_writes):
            if index == client:
                return cycle
        return None

    def record_cycle(self, client, address, after):
        """W handshake cycle of the first record written to address after a cycle."""
        for cycle in self.record_beats.get((client, address), []):
            if cycle >= after:
                return cycle
        return None


class Feeder:
    """Keeps the rings of several clients full and retires their records.

    A test that touches registers while a feeder runs must hold the feeder's
    lock, so that a post and its doorbell are never split by a feeder step.
    """

    def __init__(self, env, pool, budget=None):
        self.env = env
        self.pool = pool
        self.budget = budget or stretched(3000)
        self.lock = Lock()
        self.sources = {}
        self.seen = {}
        self.on_retire = None
        self.running = False
        self.task = None
        self.posted = {}
        self.levels = {}

    def add(self, client, source):
        self.sources[client.index] = (client, source)
        self.seen[client.index] = len(client.results)
        self.posted[client.index] = 0
        self.levels[client.index] = []

    def set_source(self, client, source):
        self.sources[client.index] = (client, source)

    async def retire(self, client):
        await client.sync_head()
        for job, seen in client.results[self.seen[client.index]:]:
            if self.on_retire is not None:
                self.on_retire(client, job, seen)
            if self.pool is not None:
                self.pool.release(job.desc.a_addr)
        self.seen[client.index] = len(client.results)

    async def top_up(self, client, source):
        posted = 0
        while client.free_entries() > 0:
            desc = source()
            if desc is None:
                break
            client.post(desc)
            posted += 1
        if posted:
            self.posted[client.index] += posted
            await client.ring_doorbell()

    async def step(self):
        for client, source in list(self.sources.values()):
            async with self.lock:
                await self.retire(client)
                self.levels[client.index].append((cycle_now(), len(client.pending)))
                if self.running and source is not None:
                    await self.top_up(client, source)

    async def _run(self, interval):
        progress = cycle_now()
        while self.running:
            before = sum(len(c.pending) for c, _ in self.sources.values())
            retired = sum(len(c.results) for c, _ in self.sources.values())
            await self.step()
            if sum(len(c.results) for c, _ in self.sources.values()) > retired or not before:
                progress = cycle_now()
            elif cycle_now() - progress > self.budget:
                self.env.error(f"no record retired for {self.budget} cycles under load")
                self.running = False
                return
            await ClockCycles(self.env.dut.clk, interval)

    def start(self, interval=8):
        self.running = True
        self.task = cocotb.start_soon(self._run(interval))

    def lowest_level(self, client, start, end):
        """Fewest entries the block held for a client at any step in the interval."""
        return min((level for cycle, level in self.levels[client] if start <= cycle < end), default=0)

    async def stop(self):
        self.running = False
        if self.task is not None:
            await self.task
            self.task = None

    async def drain(self):
        """Stop posting and wait until every posted job has been retired."""
        await self.stop()
        progress = cycle_now()
        while any(c.pending for c, _ in self.sources.values()):
            retired = sum(len(c.results) for c, _ in self.sources.values())
            async with self.lock:
                for client, _ in self.sources.values():
                    await self.retire(client)
            if sum(len(c.results) for c, _ in self.sources.values()) > retired:
                progress = cycle_now()
            elif cycle_now() - progress > self.budget:
                pending = {c.index: len(c.pending) for c, _ in self.sources.values()}
                self.env.error(f"records missing after {self.budget} cycles: {pending}")
                return False
            await ClockCycles(self.env.dut.clk, 20)
        return True


def conditioned_spd(rng, n, condition_max=1000.0, tries=400):
    """INT16 SPD matrix Q diag(lambda) Q^T with a chosen condition number.

    The eigenvalues are log-uniform between 1 and a condition number drawn
    log-uniformly from 1 to condition_max, and the matrix is scaled so that its
    largest diagonal is a log-uniform value from 2^4 to 32767. Rounding moves
    the spectrum, so the quantized matrix is measured again and rejected
    unless it is positive definite with a condition number of at most
    condition_max and the model factors it with DONE.
    """
    for _ in range(tries):
        target = float(np.exp(rng.uniform(0.0, np.log(condition_max))))
        diagonal_max = int(min(round(2 ** rng.uniform(4.0, 15.0)), 32767))
        q, r = np.linalg.qr(rng.standard_normal((n, n)))
        q *= np.sign(np.diag(r))
        if n == 1:
            eigenvalues = np.ones(1)
        else:
            eigenvalues = np.exp(rng.uniform(0.0, np.log(target), n))
            eigenvalues[0] = 1.0
            eigenvalues[-1] = target
        m = (q * eigenvalues) @ q.T
        m *= diagonal_max / np.max(np.diag(m))
        a = np.clip(np.round(m), -32768, 32767).astype(np.int64)
        a = np.tril(a) + np.tril(a, -1).T
        spectrum = np.linalg.eigvalsh(a.astype(np.float64))
        if spectrum[0] <= 0 or spectrum[-1] / spectrum[0] > condition_max:
            continue
        frac = 2 * int(rng.integers(0, 8))
        if km.factor(a, n, frac, 0).status != km.DONE:
            continue
        return a, frac, float(spectrum[-1] / spectrum[0])
    raise RuntimeError(f"no conditioned SPD matrix of order {n}")


def read_l(env, desc):
    n = desc.order
    data = env.memory.read(desc.l_addr, km.a_bytes(n))
    l_seen = np.zeros((n, n), dtype=np.int64)
    for i in range(n):
        for k in range(i + 1):
            offset = i * (i + 1) + 2 * k
            l_seen[i][k] = int.from_bytes(data[offset : offset + 2], "little", signed=True)
    return l_seen


def float_error(a, frac, lfrac, l_seen):
    """Largest distance in LSB of L from the float64 factor of the same input."""
    reference = np.linalg.cholesky(a.astype(np.float64) / 2.0**frac) * 2.0**lfrac
    lower = np.tril(np.ones_like(reference, dtype=bool))
    error = np.abs(l_seen - reference) * lower
    position = np.unravel_index(int(np.argmax(error)), error.shape)
    return float(error[position]), tuple(int(p) for p in position)


def mixed_orders(rng, low, high):
    return lambda: int(rng.integers(low, high + 1))


def spd_source(env, pool, rng, orders, tag_base, frac=0):
    counter = [0]

    def make():
        n = orders()
        if n == 1:
            a = np.array([[int(rng.integers(1, 32768))]], dtype=np.int64)
        else:
            a = st.good_spd(rng, n, frac)
        tag = (tag_base + counter[0]) & 0xFFFF
        counter[0] += 1
        return pool.place(env, a, frac, tag)

    return make


async def set_weight(env, client, weight):
    refused = await env.client_write(client, km.WEIGHT, weight, privileged=True)
    env.check(not refused, f"client {client}: WEIGHT {weight} refused")


# a job counts as waiting for a slot this long after its doorbell, the time of its descriptor fetch
FETCH_CYCLES = 400


def waiting(probe, client, start, end):
    """Jobs of a client that wait for a slot in [start, end): the fewest at the end of any cycle, and the
    cycles with none.

    A job counts from FETCH_CYCLES after its doorbell, long enough for its descriptor to be fetched, until
    its bind.
    """
    changes = {}
    tail = 0
    for cycle, index, value in probe.tail_writes:
        if index == client.index:
            due = cycle + FETCH_CYCLES
            changes[due] = changes.get(due, 0) + (value - tail) % client.ring.size
            tail = value
    for cycle in probe.starts[client.index].cycles:
        changes[cycle] = changes.get(cycle, 0) - 1

    level = 0
    fewest = None
    idle = 0
    since = start
    for cycle in sorted(changes):
        if cycle >= end:
            break
        if cycle >= start:
            fewest = level if fewest is None else min(fewest, level)
            idle += (cycle - since) * (level <= 0)
            since = cycle
        level += changes[cycle]
    fewest = level if fewest is None else min(fewest, level)
    idle += (end - since) * (level <= 0)

    # a job bound sooner than FETCH_CYCLES after its doorbell takes the count below zero
    return max(fewest, 0), idle


def check_loaded(env, probe, clients, start, end, label):
    """A client that ran out of work to dispatch makes the share meaningless, so the run fails."""
    for client in clients:
        fewest, idle = waiting(probe, client, start, end)
        env.check(idle == 0, f"{label}: client {client.index} had no job waiting for a slot in {idle} cycles")
