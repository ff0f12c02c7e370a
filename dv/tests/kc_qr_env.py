from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import kc_model as km
import kc_qr_model as qm
from kc_env import BEAT, MEM_BASE, MEM_SIZE, Client, Env, client_of_id, run_batch, value_of

WINDOW_BYTES = MEM_SIZE // km.NUM_CLIENTS
RING_BYTES = 0x400
STALL_BUDGET = 20000
DESC_READ = "descriptor"
DATA_READ = "data"
RESET_LOW = ("s_apb_pready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready", "irq")


def window_of(client):
    base = MEM_BASE + WINDOW_BYTES * client
    return base, base + WINDOW_BYTES


class Task:
    """A problem that is written to memory when its descriptor is posted.

    changes overrides descriptor fields after placement, for bad descriptors.
    The rows go to address when it is given, else to the client's arena.
    later holds the rows from the seventeenth on as software rewrites them
    when their second read is issued, so the scan sees a and b and the
    rotation sees later.
    """

    def __init__(self, a, b, opcode=0, tag=0, changes=None, junk=None, address=None, read_error=False,
                 write_error=False, later=None):
        self.a = np.asarray(a, dtype=np.int64)
        self.b = np.asarray(b, dtype=np.int64)
        self.opcode = opcode
        self.tag = tag
        self.changes = changes or {}
        self.junk = junk
        self.address = address
        self.read_error = read_error
        self.write_error = write_error
        self.later = later

    @property
    def rows(self):
        return self.a.shape[0]

    @property
    def cols(self):
        return self.a.shape[1]


class QrEnv(Env):
    def __init__(self, dut, seed=1, inst_id=0x5A):
        super().__init__(dut, seed, inst_id)
        self.model = qm.RegisterModel(inst_id)
        self.beat_strobes = {}
        self.beat_writes = Counter()
        self.row_reads = Counter()
        self.read_ids = {DESC_READ: set(), DATA_READ: set()}
        self.latencies = []
        self.rewrites = {}
        self.free_records = {}

    def ring_of(self, address):
        return next((c for c, (start, end) in self.record_ranges.items() if start <= address < end), None)

    def on_read_address(self, arid, address, length):
        super().on_read_address(arid, address, length)
        kind = DESC_READ if self.ring_of(address) is not None else DATA_READ
        self.read_ids[kind].add(arid)
        if kind == DATA_READ:
            if len(self.read_ids[DATA_READ]) == km.NUM_CLIENTS * 4:
                self.error(f"read 0x{address:08x}: row reads have used all 16 ids")
            for beat in range(length + 1):
                row = address + BEAT * beat
                self.row_reads[row] += 1

                # the read data leaves memory after the address, so the new row is what this read returns
                if self.row_reads[row] == 2 and row in self.rewrites:
                    self.write_memory(row, self.rewrites.pop(row))

    def check_read_ids(self):
        """Some id that carried descriptor fetches never carried a row read."""
        reserved = self.read_ids[DESC_READ] - self.read_ids[DATA_READ]
        self.check(reserved, f"descriptor ids {sorted(self.read_ids[DESC_READ])} all carried row reads too")

    def on_write_address(self, awid, address):
        # free outputs are taken as written once the record is issued
        job = self.free_records.pop(address, None) if client_of_id(awid) is not None else None
        for beat, strobe in job.beats.items() if job else ():
            for byte in range(BEAT):
                if strobe >> byte & 1:
                    self.expected[beat - MEM_BASE + byte] = self.memory.data[beat - MEM_BASE + byte]
        super().on_write_address(awid, address)
        if client_of_id(awid) is None:
            self.beat_writes[address] += 1

    def on_write_data(self, awid, address, strobe, data):
        super().on_write_data(awid, address, strobe, data)
        if client_of_id(awid) is not None:
            return
        expected = self.beat_strobes.get(address)
        if expected is None:
            self.error(f"data write 0x{address:08x} to no output beat of a posted job")
            return
        if strobe != expected:
            self.error(f"data write 0x{address:08x}: strobe 0x{strobe:08x}, expected 0x{expected:08x}")
        outside = bytes(0 if strobe >> byte & 1 else data[byte] for byte in range(BEAT))
        if any(outside):
            self.error(f"data write 0x{address:08x}: data outside the strobes is not zero")

    def check_row_reads(self, job, label):
        """Rows up to the sixteenth are read once, later rows twice."""
        for i in range(job.desc.rows):
            address = job.desc.a_addr + BEAT * i
            expected = 1 if i < qm.ROWS_READ_ONCE else 2
            if self.row_reads[address] != expected:
                self.error(f"{label}: row {i} read {self.row_reads[address]} times, expected {expected}")
                return

    def check_beat_writes(self, job, label):
        for address in job.beats:
            if self.beat_writes[address] != 1:
                self.error(f"{label}: beat 0x{address:08x} written {self.beat_writes[address]} times")
                return


class QrClient(Client):
    def __init__(self, env, index, ring_size=16, epsilon=0, window=None):
        win_base, win_limit = window or window_of(index)
        super().__init__(env, index, win_base, ring_size, win_base, win_limit, epsilon)
        self.arena_start = win_base + max(RING_BYTES, km.RING_ENTRY_BYTES * ring_size)
        self.arena_end = win_limit
        self.next_free = self.arena_start
        self.watch = None

    def allocate(self, size):
        """Output and row space from a circular arena that must not overrun a pending job."""
        if self.next_free + size > self.arena_end:
            self.next_free = self.arena_start
        start = self.next_free
        self.next_free += size
        job = self.overrun(start, size)
        if job is not None:
            raise RuntimeError(f"client {self.index}: arena overran pending tag 0x{job.desc.user_tag:04x}")
        return start

    def overrun(self, start, size):
        """The first pending job whose space meets [start, start + size), or None."""
        for _, _, _, job in self.pending:
            for low, high in [job.block] if job.block else qm.job_ranges(job.desc):
                if start < high and low < start + size:
                    return job
        return None

    def room(self, task):
        """Whether the task's rows and outputs fit in the arena now, beside every pending job."""
        size = BEAT * (task.rows + task.cols + 1)
        start = self.arena_start if self.next_free + size > self.arena_end else self.next_free
        return self.overrun(start, size) is None

    def pin(self, task):
        """Fix the task's space now, for rules that need its addresses before it is posted."""
        size = BEAT * (task.rows + task.cols + 1)
        if self.next_free + size > self.arena_end:
            raise RuntimeError(f"client {self.index}: pinned tasks do not fit in the arena")
        task.address = self.allocate(size)
        return task.address

    def place(self, task):
        m, n = task.rows, task.cols
        base = self.allocate(BEAT * (m + n + 1)) if task.address is None else task.address
        desc = qm.Descriptor(
            opcode=task.opcode,
            rows=m,
            cols=n,
            user_tag=task.tag,
            a_addr=base,
            r_addr=base + BEAT * m,
            x_addr=base + BEAT * (m + n),
            junk=task.junk,
        )
        desc.block = (base, base + BEAT * (m + n + 1))
        rows = bytearray(qm.pack_rows(task.a, task.b))

        # ignored elements of each row carry noise
        for i in range(m):
            for e in range(n, qm.RHS_ELEMENT):
                value = int(self.env.rng.integers(-32768, 32768))
                rows[BEAT * i + 2 * e : BEAT * i + 2 * e + 2] = value.to_bytes(2, "little", signed=True)
        self.env.write_memory(desc.a_addr, bytes(rows))
        for name, value in task.changes.items():
            setattr(desc, name, value)
        return desc

    def post(self, item, read_error=False, write_error=False):
        env = self.env
        if isinstance(item, Task):
            desc = self.place(item)
            read_error |= item.read_error
            write_error |= item.write_error
        else:
            desc = item
        index, phase = self.ring.take()
        address = self.ring.entry_address(index)
        env.write_memory(address, desc.to_bytes())
        parsed = qm.Descriptor.from_bytes(env.memory.read(address, km.RING_ENTRY_BYTES))
        job = qm.run_job(parsed, env.memory.read, self.win_base, self.win_limit, self.epsilon, read_error, write_error)
        job.block = getattr(desc, "block", None)
        job.free = False
        if isinstance(item, Task) and item.later is not None:
            job = self.rewrite_later(item, parsed, job)
            env.free_records[address] = job
        env.expect_bytes(job.writes)
        env.beat_strobes.update(job.beats)
        for beat in job.beats:
            env.beat_writes[beat] = 0
        for i in range(parsed.rows if job.problem is not None else 0):
            env.row_reads[parsed.a_addr + BEAT * i] = 0

        # space that the job must leave alone until its record
        label = f"space of client {self.index} tag 0x{parsed.user_tag:04x}"
        if job.status in (qm.BAD_DESC, qm.WINDOW_ERR):
            ranges = [job.block]
        elif job.status == qm.READ_ERR:
            ranges = qm.job_ranges(parsed)[1:]
        elif parsed.opcode == 1 and not job.problem.solved:
            ranges = [(parsed.x_addr, parsed.x_addr + BEAT)]
        else:
            ranges = []
        job.forbidden = [(low, high, label) for low, high in filter(None, ranges)]
        env.forbidden.extend(job.forbidden)

        if job.status not in (qm.BAD_DESC, qm.WINDOW_ERR):
            env.job_ranges[address] = [(low, low + BEAT) for low in job.beats]
            if env.read_ranges is not None:
                env.read_ranges.append((parsed.a_addr, parsed.a_addr + BEAT * parsed.rows))
            if env.write_ranges is not None:
                env.write_ranges.extend((low, low + BEAT) for low in job.beats)
        self.pending.append((index, address, job.record_bytes(phase), job))
        self.tail = self.ring.fetch
        return job

    def rewrite_later(self, task, desc, job):
        """Rows that change between the scan and the rotation, with results that are free but for the status."""
        env = self.env
        later_a, later_b = (np.asarray(part, dtype=np.int64) for part in task.later)
        rows = qm.pack_rows(later_a, later_b)
        first = qm.ROWS_READ_ONCE
        for i in range(later_a.shape[0]):
            env.rewrites[desc.a_addr + BEAT * (first + i)] = rows[BEAT * i : BEAT * (i + 1)]
        a = np.vstack([task.a[:first], later_a])
        b = np.concatenate([task.b[:first], later_b])
        problem = changed_problem(task.a, task.b, a, b, desc.opcode, self.epsilon)
        job.problem = problem
        job.status = problem.status
        job.free = True
        job.writes = {}
        job.beats = {desc.r_addr + BEAT * j: (1 << BEAT) - 1 for j in range(desc.cols)}
        if problem.solved:
            job.beats[desc.x_addr] = (1 << (2 * desc.cols)) - 1
        return job

    def check_free(self, address, job, seen, label):
        """Record fields that are not free, and how far the free R and z lie from the formulas."""
        env = self.env
        got = qm.decode_record(seen)
        want = qm.decode_record(job.record_bytes(got["phase"]))
        fixed = ("status", "fail_col", "user_tag")
        if any(got[name] != want[name] for name in fixed) or any(got["raw"][2:]):
            env.error(f"{label}: record {qm.describe_record(got)}, expected {qm.describe_record(want)} "
                      f"in {', '.join(fixed)} and zero words 2 to 7")
        env.expected[address - MEM_BASE : address - MEM_BASE + BEAT] = seen
        outputs = [qm.unpack_rows(env.memory.read(job.desc.r_addr + BEAT * j, BEAT), 1, 16)[0][0]
                   for j in range(job.desc.cols)]
        differ = sum(int(got_value) != want_value for row, want_row in zip(outputs, job.problem.r_out)
                     for got_value, want_value in zip(row, want_row))
        env.log.info(f"{label}: free R and z differ from the formulas in {differ} elements, "
                     f"record {qm.describe_record(got)}, formulas give {qm.describe_record(want)}")

    def check_retired(self, index, address, record, job, seen):
        env = self.env
        label = f"client {self.index} entry {index} tag 0x{job.desc.user_tag:04x} {job.desc.rows}x{job.desc.cols}"
        for entry in job.forbidden:
            env.forbidden.remove(entry)
        if job.free:
            env.cover(f"status_{qm.STATUS_NAMES.get(job.status)}")
            env.check_row_reads(job, label)
            env.check_beat_writes(job, label)
            self.check_free(address, job, seen, label)
            return
        if seen != record:
            env.error(
                f"{label}: record {qm.describe_record(qm.decode_record(seen))}, "
                f"expected {qm.describe_record(qm.decode_record(record))}"
            )
        env.cover(f"status_{qm.STATUS_NAMES.get(job.status)}")
        env.cover(f"phase_{qm.decode_record(seen)['phase']}")
        problem = job.problem
        if problem is None:
            return
        if job.status != qm.READ_ERR:
            env.check_row_reads(job, label)
        env.check_beat_writes(job, label)
        if problem.sat:
            env.cover("sat")
        if problem.status == qm.RANK_DEF:
            env.cover(f"fail_col_{problem.fail_col}")
        check_outputs(env, job, label)
        if self.watch is not None:
            self.watch(job, seen)


def changed_problem(scan_a, scan_b, a, b, opcode, epsilon):
    """The specification's formulas with the shift taken from the rows as scanned and the rows as rotated."""
    m, n = a.shape
    problem = qm.Problem(m, n, opcode, epsilon)
    problem.shift = qm.problem_shift(np.asarray(scan_a, dtype=np.int64), np.asarray(scan_b, dtype=np.int64))
    for i in range(m):
        v = [int(a[i][k]) << problem.shift for k in range(n)] + [0] * (qm.MAX_COLS - n) + [int(b[i]) << problem.shift]
        problem.apply_row(v)
    problem.rn = problem.residual_norm()
    failed = problem.find_rank()
    if failed is not None:
        problem.status = qm.RANK_DEF
        problem.fail_col = failed
    problem.output_r()
    if problem.solved:
        problem.solve()
    return problem


def check_outputs(env, job, label):
    """Compare each returned R row and x with the model, naming the first differing element."""
    desc = job.desc
    problem = job.problem
    for j in range(desc.cols):
        elements = [int(v) for v in qm.unpack_rows(env.memory.read(desc.r_addr + BEAT * j, BEAT), 1, 16)[0][0]]
        for k, (got, want) in enumerate(zip(elements, problem.r_out[j])):
            if got != want:
                env.error(f"{label}: R row {j} element {k} = {got}, expected {want}")
                return
    if problem.solved:
        seen = [int(v) for v in qm.unpack_rows(env.memory.read(desc.x_addr, BEAT), 1, desc.cols)[0][0]]
        if seen != problem.x_out:
            env.error(f"{label}: x = {seen}, expected {problem.x_out}")


def register_map():
    addresses = [km.REG_ID, km.REG_INSTANCE, km.REG_CONFIG, km.REG_IRQ_SUMMARY]
    return addresses + [km.client_address(c, o) for c in range(km.NUM_CLIENTS) for o in km.CLIENT_REGISTERS.values()]


async def compare_registers(env, label):
    for address in register_map():
        await env.read_reg(address, label=label)
    env.check_irq(label)


async def reset_in_traffic(env, clients, address, value):
    """Reset with the clients' jobs in flight, and a privileged APB write of value to address in the first cycle."""
    dut = env.dut

    # outputs of unfinished jobs and the rings may hold anything after the reset
    free = np.ones(MEM_SIZE, dtype=bool)
    for client in clients:
        free[client.ring.base - MEM_BASE : client.ring.base - MEM_BASE + 32 * client.ring.size] = False
        for _, _, _, job in client.pending:
            for low in job.beats:
                free[low - MEM_BASE : low - MEM_BASE + 32] = False
    await env.reset_in_traffic(lambda: env.regs.start_write(address, value, privileged=True))
    env.forbidden = []

    # nothing may accept a transfer until the synchronizer releases
    for edge in (1, 2):
        await RisingEdge(dut.clk)
        high = [name for name in RESET_LOW if value_of(getattr(dut, name)) != 0]
        env.check(not high, f"{high} high on edge {edge} after rst_ni rose")
    error, _ = await env.regs.finish()
    env.check(not error, "APB write in the first cycle after reset refused")
    env.model.write(address, value, privileged=True)
    await ClockCycles(dut.clk, 2)
    await compare_registers(env, "after reset: ")

    seen = np.frombuffer(bytes(env.memory.data), dtype=np.uint8)
    expected = np.frombuffer(bytes(env.expected), dtype=np.uint8)
    changed = np.nonzero((seen != expected) & free)[0]
    env.check(len(changed) == 0, f"reset: {len(changed)} bytes changed outside unfinished outputs, "
              f"first at {[hex(MEM_BASE + int(o)) for o in changed[:4]]}")
    env.accept_memory()
    env.job_ranges.clear()


async def start_env(dut, seed):
    env = QrEnv(dut, seed)
    await env.reset()
    return env


async def start_clients(env, count=1, ring_size=16, epsilon=0):
    clients = [QrClient(env, c, ring_size, epsilon) for c in range(count)]
    for client in clients:
        await client.configure()
    env.restrict_traffic()
    return clients


async def setup(dut, seed, count=1, ring_size=16):
    """Environment after reset with count clients enabled, client c on window c."""
    env = await start_env(dut, seed)
    return env, env.rng, await start_clients(env, count, ring_size)


def conclude(env, label):
    env.check_memory(label)
    env.check_read_ids()
    env.finish()


async def run_together(env, batches, stall_budget=STALL_BUDGET):
    """Run one list of tasks per client at once and wait for every record."""
    runs = [cocotb.start_soon(run_batch(env, client, tasks, stall_budget)) for client, tasks in batches]
    for run in runs:
        await run


def random_problem(rng, m, n, scale=None):
    scale = scale or 2 ** rng.uniform(1.0, 15.0)
    a = np.clip(np.round(rng.standard_normal((m, n)) * scale), -32768, 32767).astype(np.int64)
    b = np.clip(np.round(rng.standard_normal(m) * scale), -32768, 32767).astype(np.int64)
    return a, b


def arena_limited(client, source):
    """The source's tasks in order, each held back while the client's arena has no room for it.

    The arena is reused as records retire, so a ring longer than the arena could hold full stays fed.
    """
    held = []

    def make():
        if not held:
            held.append(source())
        if held[0] is None or not client.room(held[0]):
            return None
        return held.pop()

    return make


def records(client):
    return [(job, qm.decode_record(seen)) for job, seen in client.results]


def returned_r(env, job):
    """Returned R (n by n) and z of a retired job as read from memory."""
    desc = job.desc
    rows = [qm.unpack_rows(env.memory.read(desc.r_addr + BEAT * j, BEAT), 1, desc.cols) for j in range(desc.cols)]
    r = np.array([row[0][0] for row in rows], dtype=np.float64)
    z = np.array([row[1][0] for row in rows], dtype=np.float64)
    return r, z
