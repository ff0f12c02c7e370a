import math
import os
import random
from collections import Counter, deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotb.types import LogicArray

N = 16
SLOTS = 16
BANKS = 8
ISSUE_W = 26
ELEM_W = 20
A_W = 16
ACC_W = 48
WIN_W = 24
RECIP_W = 18
SQRT_W = 18
HALF_EXP_W = 6
H_RANGE = range(-7, 17)
MASK20 = (1 << ELEM_W) - 1

# spec arithmetic


def sat(x, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, x))


def as_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def raw_a(element):
    return as_signed(element, A_W)


def align(raw, shift):
    return sat(raw << (38 - 2 * shift), ACC_W)


def shift_of(matrix, order):
    top = max(max(matrix[i][i] for i in range(order)), 1)
    return (top.bit_length() + 1) // 2


def window(residual, half_exp):
    q = half_exp + 4
    full = residual >> q if q >= 0 else residual << -q
    return sat(full, WIN_W), full


def scale_element(residual, recip, half_exp, cov):
    w, full = window(residual, half_exp)
    clipped = w != full
    if half_exp + 4 < 0:
        cov["window_left"] += 1
    prod = w * recip
    if (prod + (1 << 20)) % (1 << 21) == 0 and prod != 0:
        cov["scale_tie_pos" if prod > 0 else "scale_tie_neg"] += 1
    value_full = (prod + (1 << 20)) >> 21
    value = sat(value_full, ELEM_W)
    if clipped:
        cov["window_sat"] += 1
    if value != value_full:
        cov["scale_sat"] += 1
    return value, clipped or value != value_full


def diag_element(root, half_exp, cov):
    if half_exp >= 10:
        full = root << (half_exp - 10)
    else:
        if root % (1 << (10 - half_exp)) == 1 << (9 - half_exp):
            cov["diag_tie"] += 1
        full = (root + (1 << (9 - half_exp))) >> (10 - half_exp)
    limit = (1 << (ELEM_W - 1)) - 1
    if full > limit:
        cov["diag_sat"] += 1
    return min(full, limit), full > limit


def passes_of(col, order, units):
    """Bank groups of the issue passes of a column: row r sits in bank r mod 8."""
    return sorted({(r % BANKS) // units for r in range(col, order)})


def residual_entry(rows, col, order, shift, cov):
    """Residuals of rows col+1..order-1 and the partial pivot of col+1."""
    res = {}
    for i in range(col + 1, order):
        acc = sum(rows[i][k] * rows[col][k] for k in range(col))
        full = align(raw_a(rows[i][col]), shift) - acc
        res[i] = sat(full, ACC_W)
        if res[i] != full:
            cov["acc_sat"] += 1
    part = None
    if col + 1 < order:
        acc = sum(rows[col + 1][k] ** 2 for k in range(col))
        full = align(raw_a(rows[col + 1][col + 1]), shift) - acc
        part = sat(full, ACC_W)
        if part != full:
            cov["part_sat"] += 1
    cov["dual" if col >= 8 else "split"] += 1
    return res, part


def scale_column(entry, col, order, recip, root, half_exp, cov):
    values = {}
    diag, clip = diag_element(root, half_exp, cov)
    values[col] = diag
    for i in range(col + 1, order):
        value, clipped = scale_element(entry[0][i], recip, half_exp, cov)
        values[i] = value
        clip = clip or clipped
    pivot = None
    if col + 1 < order:
        full = entry[1] - values[col + 1] ** 2
        pivot = sat(full, ACC_W)
        if pivot != full:
            cov["pivot_sat"] += 1
    cov[f"h{half_exp}"] += 1
    cov[f"order{order}"] += 1
    return values, clip, pivot


SEED_TABLE = {i: math.floor(1024 * math.sqrt(128 / (i + 0.5)) + 0.5) for i in range(32, 128)}


def rsqrt(d):
    b = d.bit_length()
    e = b - 16 if b % 2 == 0 else b - 15
    m = d << -e if e <= 0 else (d + (1 << (e - 1))) >> e
    if m == 1 << 16:
        m = 1 << 14
        e += 2
    y0 = SEED_TABLE[m >> 9]
    t0 = (m * y0 * y0) >> 16
    y1 = (y0 * (3 * 2**20 - t0)) >> 15
    t1 = (m * ((y1 * y1) >> 2)) >> 16
    y2 = (y1 * (3 * 2**30 - t1)) >> 19
    recip = min((y2 + 2**10) >> 11, 2**18 - 1)
    root = min((m * y2 + 2**25) >> 26, 2**18 - 1)
    return recip, root, e // 2


# packing


def pack(fields):
    value = 0
    for width, field in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def pack_rows(rows):
    value = 0
    for r in reversed(range(N)):
        for k in reversed(range(N)):
            value = (value << ELEM_W) | (rows[r][k] & MASK20)
    return value


def rows_with_unknowns(rows, unknown):
    bits = []
    for r in reversed(range(N)):
        for k in reversed(range(N)):
            if unknown[r][k]:
                bits.append("X" * ELEM_W)
            else:
                bits.append(format(rows[r][k] & MASK20, f"0{ELEM_W}b"))
    return LogicArray("".join(bits))


def read(signal):
    value = signal.value
    if not value.is_resolvable:
        raise AssertionError(f"{signal._name} is not known: {value}")
    return value.to_unsigned() if isinstance(value, LogicArray) else int(value)


# stimulus values


def pick(rng, width, signed=True):
    roll = rng.random()
    if signed:
        low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    else:
        low, high = 0, (1 << width) - 1
    if roll < 0.08:
        return low
    if roll < 0.16:
        return high
    if roll < 0.22:
        return rng.randint(-4, 4) if signed else rng.randint(0, 4)
    if roll < 0.5:
        bits = rng.randint(1, width - 1)
        return rng.randint(-(1 << bits), (1 << bits) - 1) if signed else rng.randint(0, (1 << bits) - 1)
    return rng.randint(low, high)


def junk_rows(rng):
    return [[rng.randint(-(1 << 19), (1 << 19) - 1) for _ in range(N)] for _ in range(N)]


def load_matrix(rng, matrix, order):
    """Slot contents after the transfer: A sign-extended below the diagonal, junk elsewhere."""
    rows = junk_rows(rng)
    for i in range(order):
        for k in range(i + 1):
            rows[i][k] = matrix[i][k]
    return rows


def random_matrix(rng, order):
    matrix = [[0] * N for _ in range(N)]
    for i in range(order):
        for k in range(i + 1):
            matrix[i][k] = pick(rng, A_W)
    return matrix


def spd_matrix(rng, order, top):
    nrng = np.random.default_rng(rng.getrandbits(32))
    while True:
        m = nrng.standard_normal((order, order))
        b = m @ m.T + order * np.eye(order) * nrng.uniform(0.2, 2.0)
        b *= top / np.max(np.diag(b))
        a = np.rint(b).astype(np.int64)
        if np.min(np.linalg.eigvalsh(a.astype(float))) > 0.5:
            break
    matrix = [[0] * N for _ in range(N)]
    for i in range(order):
        for k in range(i + 1):
            matrix[i][k] = int(a[i][k])
    return matrix, a


# parameter sources for the scale commands


class RandomRoots:
    needs_pivot = False

    def __init__(self, rng, half_exps=H_RANGE):
        self.rng = rng
        self.half_exps = list(half_exps)

    def __call__(self, job):
        rng = self.rng
        return pick(rng, RECIP_W, False), pick(rng, SQRT_W, False), rng.choice(self.half_exps)


class SweepRoots(RandomRoots):
    def __init__(self, rng, half_exps):
        super().__init__(rng, half_exps)
        self.index = 0

    def __call__(self, job):
        half_exp = self.half_exps[self.index % len(self.half_exps)]
        self.index += 1
        return pick(self.rng, RECIP_W, False), pick(self.rng, SQRT_W, False), half_exp


class PivotRoots:
    """Roots of the pivots the array returns, as the square-root unit would give them."""

    needs_pivot = True

    def __call__(self, job):
        d = job.pivots[job.col]
        if d <= 0:
            job.not_pd = job.col
            return None
        return rsqrt(d)


class TieRoots:
    """Picks RCP, SQ and h so that one element and the diagonal land on a rounding tie."""

    needs_pivot = False

    def __init__(self, rng):
        self.rng = rng

    def __call__(self, job):
        rng = self.rng
        half_exps = list(H_RANGE)
        rng.shuffle(half_exps)
        recip = pick(rng, RECIP_W, False)
        half_exp = half_exps[0]
        if job.entry is not None and job.entry[0]:
            row = rng.choice(sorted(job.entry[0]))
            for h in half_exps:
                w, full = window(job.entry[0][row], h)
                if w == 0 or w != full:
                    continue
                zeros = (abs(w) & -abs(w)).bit_length() - 1
                if 3 <= zeros <= 20:
                    power = 20 - zeros
                    odd = rng.randrange(1, 1 << (RECIP_W - power), 2)
                    recip, half_exp = odd << power, h
                    break
        root = pick(rng, SQRT_W, False)
        if half_exp < 10 and 10 - half_exp <= SQRT_W:
            drop = 10 - half_exp
            root = ((rng.getrandbits(SQRT_W) >> drop) << drop) | (1 << (drop - 1))
        return recip, root, half_exp


# slot sequencing


class Job:
    def __init__(self, order, shift, rows, roots, fresh=None):
        self.order = order
        self.shift = shift
        self.rows = rows
        self.roots = roots
        self.fresh = fresh
        self.slot = None
        self.col = 0
        self.issue_at = None
        self.scale_at = None
        self.entry = None
        self.passes = []
        self.pivots = {}
        self.outstanding = 0
        self.done = False
        self.not_pd = None
        self.lprime = [[0] * N for _ in range(N)]

    def bind(self, slot, cycle):
        self.slot = slot
        self.pivots[0] = align(raw_a(self.rows[0][0]), self.shift)
        if self.order == 1:
            self.scale_at = cycle
        else:
            self.issue_at = cycle

    def can_issue(self, cycle):
        if self.done or self.issue_at is None or self.issue_at > cycle:
            return False
        if not self.roots.needs_pivot:
            return True
        # like the sequencer, issue a column only once its pivot has passed
        if self.col not in self.pivots:
            return False
        if self.pivots[self.col] <= 0:
            self.not_pd = self.col
            self.done = True
            return False
        return True

    def can_scale(self, cycle):
        if self.done or self.scale_at is None or self.scale_at > cycle:
            return False
        return self.col in self.pivots or not self.roots.needs_pivot


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.units = dot_units(dut)
        self.open_passes = set()
        self.cycle = 0
        self.cov = Counter()
        self.errors = []
        self.expect_ready = deque()
        self.expect_column = deque()
        self.expect_pivot = deque()
        self.ready_latency = set()
        self.column_latency = set()
        self.finished = []
        self.unknown_junk = False
        self.unknown_driven = False

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        dut.issue_valid_i.value = 0
        dut.scale_valid_i.value = 0
        dut.issue_i.value = 0
        dut.scale_i.value = 0
        dut.rows_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)

    # output checks

    def sample(self):
        dut = self.dut
        if self.unknown_driven:
            if not dut.rows_i.value.is_resolvable:
                self.cov["unknown_driven"] += 1
            self.unknown_driven = False

        if read(dut.res_ready_valid_o):
            value = read(dut.res_ready_o)
            slot, col = value >> 4, value & 0xF
            if not self.expect_ready:
                self.error(f"unexpected res_ready slot {slot} col {col}")
            else:
                job, want_slot, want_col, issued = self.expect_ready.popleft()
                self.ready_latency.add(self.cycle - issued)
                if (slot, col) != (want_slot, want_col):
                    self.error(f"res_ready {slot}/{col}, expected {want_slot}/{want_col}")
                job.outstanding -= 1
                if not job.done:
                    job.scale_at = self.cycle + 1 + (self.rng.random() < 0.3) * self.rng.randint(1, 4)

        write_valid = read(dut.res_wr_valid_o)
        done_valid = read(dut.col_done_valid_o)
        if write_valid != done_valid:
            self.error("res_wr and col_done not in the same cycle")
        if write_valid:
            self.check_column()

        if self.expect_pivot and self.cycle > self.expect_pivot[0][4] + 2:
            job, slot, col, _, _ = self.expect_pivot.popleft()
            self.error(f"pivot {slot}/{col} missing")
            job.outstanding -= 1
        if read(dut.pivot_valid_o):
            value = read(dut.pivot_o)
            slot, col, d = value >> 52, (value >> 48) & 0xF, as_signed(value, ACC_W)
            if not self.expect_pivot:
                self.error(f"unexpected pivot slot {slot} col {col}")
            else:
                job, want_slot, want_col, want_d, written = self.expect_pivot.popleft()
                if self.cycle - written not in (1, 2):
                    self.error(f"pivot {slot}/{col} came {self.cycle - written} cycles after its column")
                if (slot, col, d) != (want_slot, want_col, want_d):
                    self.error(f"pivot {slot}/{col} = {d}, expected {want_slot}/{want_col} = {want_d}")
                job.pivots[want_col] = want_d
                job.outstanding -= 1

    def check_column(self):
        dut = self.dut
        write = read(dut.res_wr_o)
        done = read(dut.col_done_o)
        slot = write >> (N * N + N * N * ELEM_W)
        mask = (write >> (N * N * ELEM_W)) & ((1 << (N * N)) - 1)
        data = write & ((1 << (N * N * ELEM_W)) - 1)
        done_slot, done_col, done_sat = done >> 5, (done >> 1) & 0xF, done & 1
        if not self.expect_column:
            self.error(f"unexpected res_wr slot {slot}")
            return
        job, col, values, clip, pivot, scaled = self.expect_column.popleft()
        self.column_latency.add(self.cycle - scaled)
        want_mask = 0
        for i in range(col, job.order):
            want_mask |= 1 << (i * N + col)
        if (slot, done_slot, done_col) != (job.slot, job.slot, col):
            self.error(f"column {slot}/{done_slot}/{done_col}, expected {job.slot}/{col}")
        if mask != want_mask:
            self.error(f"slot {slot} col {col}: mask {mask:#x}, expected {want_mask:#x}")
        for i in range(col, job.order):
            got = as_signed(data >> ((i * N + col) * ELEM_W), ELEM_W)
            if got != values[i]:
                self.error(f"slot {slot} L'({i},{col}) = {got}, expected {values[i]}")
        if done_sat != int(clip):
            self.error(f"slot {slot} col {col}: sat {done_sat}, expected {int(clip)}")
        self.cov["column_sat" if clip else "column_clean"] += 1

        for i in range(col, job.order):
            job.lprime[i][col] = values[i]
            job.rows[i][col] = values[i]
        job.outstanding -= 1
        if pivot is not None:
            self.expect_pivot.append((job, job.slot, col + 1, pivot, self.cycle))
            job.outstanding += 1
        if col == job.order - 1:
            job.done = True
            return
        job.col = col + 1
        if job.col < job.order - 1:
            job.issue_at = self.cycle + 1 + (self.rng.random() < 0.3) * self.rng.randint(1, 6)
        else:
            job.scale_at = self.cycle + 1

    # stimulus

    def issue(self, job):
        """One issue pass; the slot contents stay the same over the passes of a column."""
        rng = self.rng
        if not job.passes:
            if job.fresh:
                job.rows = job.fresh(rng, job.col, job.order)
            job.entry = residual_entry(job.rows, job.col, job.order, job.shift, self.cov)
            job.passes = passes_of(job.col, job.order, self.units)
            if len(job.passes) > 1:
                self.cov["multi_pass"] += 1
        if self.open_passes - {id(job)}:
            self.cov["pass_interleaved"] += 1
        group = job.passes.pop(0)
        last = not job.passes
        if last:
            self.open_passes.discard(id(job))
            job.issue_at = None
            job.outstanding += 1
            self.expect_ready.append((job, job.slot, job.col, self.cycle))
        else:
            self.open_passes.add(id(job))
            job.issue_at = self.cycle + 1 + (rng.random() < 0.3) * rng.randint(1, 4)
        self.dut.issue_valid_i.value = 1
        self.dut.issue_i.value = pack(
            [(3, group), (1, last), (2, 0), (3, 0), (4, job.slot), (4, job.col), (5, job.order), (4, job.shift)]
        )
        self.drive_rows(job.rows, job.order)

    def drive_rows(self, rows, order):
        if self.unknown_junk:
            unknown = [[r >= order or k > r for k in range(N)] for r in range(N)]
            self.dut.rows_i.value = rows_with_unknowns(rows, unknown)
            self.unknown_driven = True
        else:
            self.dut.rows_i.value = pack_rows(rows)

    def scale(self, job):
        params = job.roots(job)
        job.scale_at = None
        if params is None:
            job.done = True
            return False
        recip, root, half_exp = params
        entry = job.entry if job.col < job.order - 1 else None
        values, clip, pivot = scale_column(entry, job.col, job.order, recip, root, half_exp, self.cov)
        job.outstanding += 1
        self.expect_column.append((job, job.col, values, clip, pivot, self.cycle))
        self.dut.scale_valid_i.value = 1
        self.dut.scale_i.value = pack(
            [
                (4, job.slot),
                (4, job.col),
                (5, job.order),
                (RECIP_W, recip),
                (SQRT_W, root),
                (HALF_EXP_W, half_exp),
            ]
        )
        return True

    async def run(self, jobs, issue_rate=1.0, scale_rate=1.0, max_cycles=40000):
        dut = self.dut
        rng = self.rng
        waiting = deque(jobs)
        slots = [None] * SLOTS
        last_issue = False
        while waiting or any(slots) or self.expect_ready or self.expect_column or self.expect_pivot:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.cycle > max_cycles:
                self.error("run did not finish")
                break
            self.sample()

            for slot, job in enumerate(slots):
                if job is not None and job.done and job.outstanding == 0:
                    self.finished.append(job)
                    slots[slot] = None
            free = [slot for slot, job in enumerate(slots) if job is None]
            rng.shuffle(free)
            while free and waiting and rng.random() < 0.7:
                slot = free.pop()
                slots[slot] = waiting.popleft()
                slots[slot].bind(slot, self.cycle)

            # idle inputs carry junk so only the valid bits may matter
            dut.issue_valid_i.value = 0
            dut.scale_valid_i.value = 0
            dut.issue_i.value = rng.getrandbits(ISSUE_W)
            dut.scale_i.value = rng.getrandbits(55)
            if rng.random() < 0.2:
                dut.rows_i.value = pack_rows(junk_rows(rng))

            active = [job for job in slots if job is not None]
            can_issue = [job for job in active if job.can_issue(self.cycle)]
            did_issue = False
            if can_issue and rng.random() < issue_rate:
                self.issue(rng.choice(can_issue))
                did_issue = True
            can_scale = [job for job in active if job.can_scale(self.cycle)]
            did_scale = False
            while can_scale and rng.random() < scale_rate:
                job = rng.choice(can_scale)
                if self.scale(job):
                    did_scale = True
                    break
                can_scale.remove(job)
            if did_issue and last_issue:
                self.cov["issue_back_to_back"] += 1
            if did_issue and did_scale:
                self.cov["issue_with_scale"] += 1
            last_issue = did_issue

        dut.issue_valid_i.value = 0
        dut.scale_valid_i.value = 0
        await ClockCycles(dut.clk_i, 8)
        for name in ("res_ready_valid_o", "res_wr_valid_o", "pivot_valid_o"):
            if read(getattr(dut, name)):
                self.error(f"{name} raised after the run")

    def finish(self, needs=()):
        log = self.dut._log
        log.info(f"{self.cycle} cycles, {len(self.finished)} jobs, latencies {self.ready_latency} {self.column_latency}")
        log.info("coverage " + ", ".join(f"{key}={value}" for key, value in sorted(self.cov.items())))
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        assert len(self.ready_latency) <= 1 and len(self.column_latency) <= 1, "latency varies"
        missing = [name for name in needs if self.cov[name] == 0]
        assert not missing, f"not reached: {missing}"


def dot_units(dut):
    """Dot units built: the top parameter, or NUM_DOT_UNITS where the simulator hides it."""
    try:
        units = int(dut.NumDotUnits.value)
    except AttributeError:
        units = int(os.environ.get("NUM_DOT_UNITS", "8"))
    assert units in (1, 2, 4, 8), f"no build has {units} dot units"
    dut._log.info(f"{units} dot units")
    return units


def pass_needs(bench):
    return ["multi_pass", "pass_interleaved"] if bench.units < BANKS else []


def all_orders(rng, count):
    orders = list(range(1, N + 1)) * (count // N + 1)
    rng.shuffle(orders)
    return orders[:count]


def fresh_rows(rng, col, order):
    """Independent slot contents for every issue, full 20-bit range everywhere."""
    rows = junk_rows(rng)
    for i in range(N):
        for k in range(N):
            rows[i][k] = pick(rng, ELEM_W)
    return rows


@cocotb.test()
async def test_columns_all_orders(dut):
    """Follows every order through all its columns with random roots, both unit modes."""
    bench = Bench(dut, 11)
    await bench.reset()
    rng = bench.rng
    jobs = []
    for order in all_orders(rng, 48):
        matrix = random_matrix(rng, order)
        jobs.append(Job(order, rng.randint(1, 8), load_matrix(rng, matrix, order), RandomRoots(rng)))
    await bench.run(jobs)
    needs = ["split", "dual", "column_sat", "column_clean", "issue_back_to_back", "issue_with_scale"]
    bench.finish(needs + pass_needs(bench) + [f"order{n}" for n in range(1, N + 1)])


@cocotb.test()
async def test_full_range_operands(dut):
    """Fresh full-range slot contents on every issue drive the accumulators into saturation."""
    bench = Bench(dut, 23)
    await bench.reset()
    rng = bench.rng
    jobs = []
    for order in all_orders(rng, 40):
        shift = rng.choice([0, 1, 1, 2, rng.randint(0, 15)])
        jobs.append(Job(order, shift, fresh_rows(rng, 0, order), RandomRoots(rng), fresh=fresh_rows))
    await bench.run(jobs)
    bench.finish(["acc_sat", "part_sat", "pivot_sat", "window_sat", "scale_sat", "diag_sat", "dual"])


@cocotb.test()
async def test_factor_spd(dut):
    """Factors SPD matrices with roots from the square-root arithmetic and compares with floating point."""
    bench = Bench(dut, 37)
    await bench.reset()
    rng = bench.rng
    jobs = []
    floats = {}
    for order in all_orders(rng, 48):
        top = rng.choice([3, 200, 5000, 32767, rng.randint(1, 32767)])
        matrix, dense = spd_matrix(rng, order, top)
        job = Job(order, shift_of(matrix, order), load_matrix(rng, matrix, order), PivotRoots())
        floats[id(job)] = np.linalg.cholesky(dense.astype(float))
        jobs.append(job)
    for order in (2, 5, 9, 16):
        matrix = random_matrix(rng, order)
        for i in range(order):
            matrix[i][i] = abs(matrix[i][i]) % 3000 + 1
        jobs.append(Job(order, shift_of(matrix, order), load_matrix(rng, matrix, order), PivotRoots()))
    await bench.run(jobs, issue_rate=0.8, scale_rate=0.9)

    worst = 0.0
    for job in bench.finished:
        if id(job) not in floats or job.not_pd is not None:
            continue
        frac = 15 - job.shift
        exact = floats[id(job)]
        scale_max = np.max(np.abs(exact))
        for i in range(job.order):
            for k in range(i + 1):
                value = sat((job.lprime[i][k] + 8) >> 4, 16) / 2**frac
                worst = max(worst, abs(value - exact[i][k]) / scale_max)
    dut._log.info(f"worst relative error against floating point {worst:.2e}")
    assert worst < 1e-2, f"fixed-point factor drifts from floating point by {worst}"
    assert sum(job.not_pd is not None for job in bench.finished) > 0, "no pivot failed"
    bench.finish(["split", "dual"] + [f"order{n}" for n in range(1, N + 1)])


@cocotb.test()
async def test_rounding_ties(dut):
    """Scale products and diagonals placed exactly on the rounding tie."""
    bench = Bench(dut, 41)
    await bench.reset()
    rng = bench.rng
    jobs = []
    for order in all_orders(rng, 40):
        matrix = random_matrix(rng, order)
        jobs.append(Job(order, rng.randint(4, 8), load_matrix(rng, matrix, order), TieRoots(rng)))
    await bench.run(jobs)
    bench.finish(["scale_tie_pos", "scale_tie_neg", "diag_tie"])


@cocotb.test()
async def test_half_exp_sweep(dut):
    """Every h from -7 to 16, then the rest of the 6-bit field."""
    bench = Bench(dut, 53)
    await bench.reset()
    rng = bench.rng
    roots = SweepRoots(rng, list(H_RANGE))
    jobs = []
    for order in all_orders(rng, 40):
        jobs.append(Job(order, rng.randint(1, 8), load_matrix(rng, random_matrix(rng, order), order), roots))
    wide = SweepRoots(rng, list(range(-32, 32)))
    for order in (16, 16, 12, 9, 16, 16):
        jobs.append(Job(order, rng.randint(0, 15), fresh_rows(rng, 0, order), wide, fresh=fresh_rows))
    await bench.run(jobs)
    bench.finish([f"h{h}" for h in range(-32, 32)] + ["window_left", "window_sat", "diag_sat"])


@cocotb.test()
async def test_unknown_stale_elements(dut):
    """Elements above the diagonal and rows past the order are X and must not reach any output."""
    bench = Bench(dut, 67)
    bench.unknown_junk = True
    await bench.reset()
    rng = bench.rng
    jobs = []
    for order in all_orders(rng, 32):
        matrix = random_matrix(rng, order)
        jobs.append(Job(order, rng.randint(1, 8), load_matrix(rng, matrix, order), RandomRoots(rng)))
    await bench.run(jobs, issue_rate=0.7, scale_rate=0.7)
    bench.finish(["split", "dual", "unknown_driven"] + pass_needs(bench))
