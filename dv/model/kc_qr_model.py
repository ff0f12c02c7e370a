import numpy as np

import kc_model as km
from kc_model import BAD_DESC, DONE, READ_ERR, WINDOW_ERR, WRITE_ERR, sat

ID_VALUE = 0x4B510100
CONFIG_VALUE = 0x04400910
MAX_ROWS = 64
MAX_COLS = 8
LANES = 9
RHS_ELEMENT = 15
SLOTS = 16
JOB_TAGS = 64
TAGS_PER_CLIENT = 48
RECORDS_OPEN = 32
ROWS_READ_ONCE = 16

RANK_DEF = 1

STATUS_NAMES = {
    DONE: "DONE",
    RANK_DEF: "RANK_DEF",
    READ_ERR: "READ_ERR",
    WRITE_ERR: "WRITE_ERR",
    WINDOW_ERR: "WINDOW_ERR",
    BAD_DESC: "BAD_DESC",
}

RS_LIMIT = 2**56 - 1
RN_LIMIT = 2**27 - 1
SQRT_INPUT_BITS = 48


def rounded(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def output_shift(largest):
    if largest < 2**15:
        return 0
    shift = largest.bit_length() - 15
    if rounded(largest, shift) > 32767:
        shift += 1
    return shift


def problem_shift(a, b):
    """Shift of the problem from the largest squared column norm of [A | b]."""
    columns = [sum(int(v) * int(v) for v in column) for column in a.T] + [sum(int(v) * int(v) for v in b)]
    return min(25, (52 - max(columns).bit_length()) >> 1)


def rsqrt(d):
    """(y, h, SQ) of the square-root unit for an integer d >= 1."""
    assert d >= 1
    k = 0
    while d >> k >= 1 << SQRT_INPUT_BITS:
        k += 2
    m, half = km.normalize(d >> k)
    h = half + k // 2
    rcp, sq = km.rsqrt_mantissa(m)
    if 2 * h <= 16:
        wide = d << (16 - 2 * h)
    else:
        wide = d >> (2 * h - 16)
    t = (wide * rcp * rcp) >> 36
    y = (rcp * (3 * 2**30 - t)) >> 26
    return y, h, sq


class Problem:
    def __init__(self, m, n, opcode, epsilon):
        self.m, self.n = m, n
        self.opcode = opcode
        self.epsilon = epsilon
        self.shift = 0
        self.r = [[0] * LANES for _ in range(n)]
        self.loaded = [False] * n
        self.rs = 0
        self.rn = 0
        self.status = DONE
        self.fail_col = 0
        self.sat = False
        self.q = 0
        self.r_out = [[0] * 16 for _ in range(n)]
        self.residual = 0
        self.r_exp = 0
        self.fx = 0
        self.x_internal = [0] * n
        self.x_out = [0] * n
        self.x_exp = 0
        self.rotations = 0

    def clip(self, value, width):
        value, hit = sat(value, width)
        self.sat |= hit
        return value

    @property
    def solved(self):
        return self.opcode == 1 and self.status == DONE

    def rotate(self, v, j):
        p = self.r[j][j]
        q = v[j]
        y, h, _ = rsqrt(p * p + q * q)
        half = 1 << (7 + h)
        c = self.clip((p * y + half) >> (8 + h), 24)
        s = self.clip((q * y + half) >> (8 + h), 24)
        row = self.r[j]
        new_row = [self.clip((c * row[k] + s * v[k] + 2**21) >> 22, 28) for k in range(LANES)]
        new_v = [0 if k == j else self.clip((c * v[k] - s * row[k] + 2**21) >> 22, 28) for k in range(LANES)]
        self.r[j] = new_row
        self.rotations += 1
        return new_v

    def apply_row(self, v):
        for j in range(self.n):
            if v[j] == 0:
                continue
            if not self.loaded[j]:
                sign = 1 if v[j] > 0 else -1
                self.r[j] = [self.clip(sign * value, 28) for value in v]
                self.loaded[j] = True
                return
            v = self.rotate(v, j)
        self.rs = min(self.rs + v[8] * v[8], RS_LIMIT)

    def residual_norm(self):
        if self.rs == 0:
            return 0
        _, h, sq = rsqrt(self.rs)
        if h >= 10:
            value = sq << (h - 10)
            if value > RN_LIMIT:
                self.sat = True
                value = RN_LIMIT
            return value
        return (sq + (1 << (9 - h))) >> (10 - h)

    def find_rank(self):
        threshold = self.epsilon << self.shift
        for j in range(self.n):
            if not self.loaded[j] or self.r[j][j] <= threshold:
                return j
        return None

    def output_r(self):
        largest = self.rn
        for j in range(self.n):
            if self.loaded[j]:
                largest = max(largest, max(abs(value) for value in self.r[j]))
        self.q = output_shift(largest)
        for j in range(self.n):
            if not self.loaded[j]:
                continue
            for k in range(j, self.n):
                self.r_out[j][k] = self.clip(rounded(self.r[j][k], self.q), 16)
            self.r_out[j][RHS_ELEMENT] = self.clip(rounded(self.r[j][8], self.q), 16)
        self.residual = self.clip(rounded(self.rn, self.q), 16)
        self.r_exp = self.q - self.shift

    def solve(self):
        n = self.n
        recips = [rsqrt(self.r[j][j] ** 2) for j in range(n)]
        largest_z = max(abs(self.r[j][8]) for j in range(n))
        if largest_z == 0:
            self.fx = 0
            x = [0] * n
        else:
            self.fx = 35 + min(h for _, h, _ in recips) - largest_z.bit_length()
            x = [0] * n
            for i in reversed(range(n)):
                y, h, _ = recips[i]
                t = self.clip((self.r[i][8] << self.fx) - sum(self.r[i][k] * x[k] for k in range(i + 1, n)), 76)
                x[i] = self.clip((t * y + (1 << (29 + h))) >> (30 + h), 48)
        self.x_internal = x
        qx = output_shift(max(abs(value) for value in x))
        self.x_out = [self.clip(rounded(value, qx), 16) for value in x]
        self.x_exp = qx - self.fx


def solve_problem(a, b, opcode=0, epsilon=0):
    """Returned R, z, residual, x and record fields of one problem.

    a is m by n, b has m elements, both INT16.
    """
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    m, n = a.shape
    problem = Problem(m, n, opcode, epsilon)
    sh = problem_shift(a, b)
    problem.shift = sh
    for i in range(m):
        v = [int(a[i][k]) << sh for k in range(n)] + [0] * (MAX_COLS - n) + [int(b[i]) << sh]
        problem.apply_row(v)

    problem.rn = problem.residual_norm()
    failed = problem.find_rank()
    if failed is not None:
        problem.status = RANK_DEF
        problem.fail_col = failed
    problem.output_r()
    if problem.solved:
        problem.solve()
    return problem


# descriptors, records and memory


# descriptor fields as (word, lowest bit, mask)
DESCRIPTOR_FIELDS = {
    "opcode": (0, 0, 0xF),
    "rows": (0, 8, 0x7F),
    "cols": (0, 16, 0xF),
    "user_tag": (1, 0, 0xFFFF),
    "a_addr": (2, 0, 0xFFFFFFFF),
    "r_addr": (3, 0, 0xFFFFFFFF),
    "x_addr": (4, 0, 0xFFFFFFFF),
}

# bits of each word that the block reads, any other bit may carry junk
USED_BITS = [0] * 8
for _word, _low, _mask in DESCRIPTOR_FIELDS.values():
    USED_BITS[_word] |= _mask << _low


class Descriptor:
    def __init__(self, opcode=0, rows=1, cols=1, user_tag=0, a_addr=0, r_addr=0, x_addr=0, junk=None):
        self.opcode = opcode
        self.rows = rows
        self.cols = cols
        self.user_tag = user_tag
        self.a_addr = a_addr
        self.r_addr = r_addr
        self.x_addr = x_addr
        self.junk = junk or [0] * 8

    def words(self):
        words = list(self.junk)
        for name, (word, low, mask) in DESCRIPTOR_FIELDS.items():
            words[word] = words[word] & ~(mask << low) | (getattr(self, name) & mask) << low
        return words

    def to_bytes(self):
        return b"".join(word.to_bytes(4, "little") for word in self.words())

    @classmethod
    def from_bytes(cls, data):
        words = [int.from_bytes(data[4 * i : 4 * i + 4], "little") for i in range(8)]
        fields = {name: words[word] >> low & mask for name, (word, low, mask) in DESCRIPTOR_FIELDS.items()}
        return cls(**fields)


def random_junk(rng):
    return [int(rng.integers(0, 1 << 32)) & ~used & 0xFFFFFFFF for used in USED_BITS]


def job_ranges(desc):
    ranges = [(desc.a_addr, desc.a_addr + 32 * desc.rows), (desc.r_addr, desc.r_addr + 32 * desc.cols)]
    if desc.opcode == 1:
        ranges.append((desc.x_addr, desc.x_addr + 32))
    return ranges


def check_descriptor(desc, win_base, win_limit):
    if desc.opcode not in (0, 1):
        return BAD_DESC
    if not 1 <= desc.rows <= MAX_ROWS or not 1 <= desc.cols <= MAX_COLS:
        return BAD_DESC
    if desc.a_addr % 32 or desc.r_addr % 32 or (desc.opcode == 1 and desc.x_addr % 32):
        return BAD_DESC
    if not all(km.inside(start, end, win_base, win_limit) for start, end in job_ranges(desc)):
        return WINDOW_ERR
    return None


def pack_rows(a, b):
    a = np.asarray(a, dtype=np.int64)
    data = bytearray()
    for i in range(a.shape[0]):
        elements = [0] * 16
        elements[: a.shape[1]] = [int(v) for v in a[i]]
        elements[RHS_ELEMENT] = int(b[i])
        data += b"".join(v.to_bytes(2, "little", signed=True) for v in elements)
    return bytes(data)


def unpack_rows(data, m, n):
    elements = [
        [int.from_bytes(data[32 * i + 2 * e : 32 * i + 2 * e + 2], "little", signed=True) for e in range(16)]
        for i in range(m)
    ]
    a = np.array([row[:n] for row in elements], dtype=np.int64).reshape(m, n)
    b = np.array([row[RHS_ELEMENT] for row in elements], dtype=np.int64)
    return a, b


def elements_bytes(elements):
    return b"".join(int(v).to_bytes(2, "little", signed=True) for v in elements)


def record_words(phase, status, user_tag, problem=None):
    word0 = (phase & 1) | (status & 0x7) << 4
    word1 = user_tag & 0xFFFF
    if problem is not None and status in (DONE, RANK_DEF, WRITE_ERR):
        fail_col = problem.fail_col if problem.status == RANK_DEF else 0
        x_exp = problem.x_exp if problem.solved else 0
        word0 |= int(problem.sat) << 7 | fail_col << 8 | (problem.r_exp & 0xFF) << 16 | (x_exp & 0xFF) << 24
        word1 |= (problem.residual & 0xFFFF) << 16
    return [word0, word1, 0, 0, 0, 0, 0, 0]


def decode_record(data):
    words = [int.from_bytes(data[4 * i : 4 * i + 4], "little") for i in range(8)]
    return {
        "phase": words[0] & 1,
        "status": (words[0] >> 4) & 0x7,
        "sat": (words[0] >> 7) & 1,
        "fail_col": (words[0] >> 8) & 0xF,
        "r_exp": km.to_signed(words[0] >> 16, 8),
        "x_exp": km.to_signed(words[0] >> 24, 8),
        "user_tag": words[1] & 0xFFFF,
        "residual": km.to_signed(words[1] >> 16, 16),
        "raw": words,
    }


def describe_record(record):
    return (
        f"[{STATUS_NAMES.get(record['status'], record['status'])} phase {record['phase']} "
        f"sat {record['sat']} col {record['fail_col']} r_exp {record['r_exp']} x_exp {record['x_exp']} "
        f"residual {record['residual']} tag 0x{record['user_tag']:04x}]"
    )


class Job:
    def __init__(self, desc, status, problem=None, writes=None, beats=None):
        self.desc = desc
        self.status = status
        self.problem = problem
        self.writes = writes or {}
        self.beats = beats or {}

    def record(self, phase):
        return record_words(phase, self.status, self.desc.user_tag, self.problem)

    def record_bytes(self, phase):
        return b"".join(word.to_bytes(4, "little") for word in self.record(phase))


def run_job(desc, read_memory, win_base, win_limit, epsilon, read_error=False, write_error=False):
    """Status, problem and data writes of one descriptor.

    writes maps every byte address to its value and beats maps every beat
    address to its expected strobe mask.
    """
    error = check_descriptor(desc, win_base, win_limit)
    if error is not None:
        return Job(desc, error)
    if read_error:
        return Job(desc, READ_ERR)
    m, n = desc.rows, desc.cols
    a, b = unpack_rows(read_memory(desc.a_addr, 32 * m), m, n)
    problem = solve_problem(a, b, desc.opcode, epsilon)
    writes = {}
    beats = {}
    for j in range(n):
        address = desc.r_addr + 32 * j
        for offset, value in enumerate(elements_bytes(problem.r_out[j])):
            writes[address + offset] = value
        beats[address] = (1 << 32) - 1
    if problem.solved:
        for offset, value in enumerate(elements_bytes(problem.x_out)):
            writes[desc.x_addr + offset] = value
        beats[desc.x_addr] = (1 << (2 * n)) - 1
    status = WRITE_ERR if write_error else problem.status
    return Job(desc, status, problem, writes, beats)


class RegisterModel(km.RegisterModel):
    def read(self, address, privileged=False):
        if address == km.REG_ID:
            return ID_VALUE, False
        if address == km.REG_CONFIG:
            return CONFIG_VALUE, False
        return super().read(address, privileged)
