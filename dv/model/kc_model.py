import math

import numpy as np

MAX_ORDER = 16
RING_ENTRY_BYTES = 32
BEAT_BYTES = 32

ID_VALUE = 0x4B430100
CONFIG_VALUE = 0x04300810
NUM_CLIENTS = 4
DOT_UNITS = 8
DOT_UNIT_COUNTS = (1, 2, 4, 8)
CONFIG_DOT_SHIFT = 8
CONFIG_DOT_MASK = 0xFF << CONFIG_DOT_SHIFT

# record status codes
DONE = 0
NOT_PD = 1
READ_ERR = 2
WRITE_ERR = 3
WINDOW_ERR = 4
BAD_DESC = 5

STATUS_NAMES = {
    DONE: "DONE",
    NOT_PD: "NOT_PD",
    READ_ERR: "READ_ERR",
    WRITE_ERR: "WRITE_ERR",
    WINDOW_ERR: "WINDOW_ERR",
    BAD_DESC: "BAD_DESC",
}

# global registers
REG_ID = 0x000
REG_INSTANCE = 0x004
REG_CONFIG = 0x008
REG_IRQ_SUMMARY = 0x00C

# client registers, offsets in the client block
CLIENT_BASE = 0x100
CLIENT_STRIDE = 0x40
CTRL = 0x00
STATUS = 0x04
RING_BASE = 0x08
RING_SIZE = 0x0C
HEAD = 0x10
TAIL = 0x14
WIN_BASE = 0x18
WIN_LIMIT = 0x1C
WEIGHT = 0x20
EPSILON = 0x24
IRQ_STATUS = 0x28
IRQ_ENABLE = 0x2C
FAIL_INDEX = 0x30

CLIENT_REGISTERS = {
    "CTRL": CTRL,
    "STATUS": STATUS,
    "RING_BASE": RING_BASE,
    "RING_SIZE": RING_SIZE,
    "HEAD": HEAD,
    "TAIL": TAIL,
    "WIN_BASE": WIN_BASE,
    "WIN_LIMIT": WIN_LIMIT,
    "WEIGHT": WEIGHT,
    "EPSILON": EPSILON,
    "IRQ_STATUS": IRQ_STATUS,
    "IRQ_ENABLE": IRQ_ENABLE,
    "FAIL_INDEX": FAIL_INDEX,
}

HALT_DESC_READ = 1
HALT_RECORD_WRITE = 2

IRQ_DONE = 1
IRQ_ERROR = 2
IRQ_DRAINED = 4


def client_address(client, offset):
    return CLIENT_BASE + CLIENT_STRIDE * client + offset


# integer helpers


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if value < low:
        return low, True
    if value > high:
        return high, True
    return value, False


def to_signed(value, width):
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value


def round_up(value, multiple):
    return (value + multiple - 1) // multiple * multiple


def scale_shift(a_matrix, n):
    largest = max(int(a_matrix[j][j]) for j in range(n))
    return (max(largest, 1).bit_length() + 1) // 2


def aligned(a_value, shift):
    return sat(int(a_value) << (38 - 2 * shift), 48)[0]


# square-root unit

SEED_TABLE = {
    i: int(math.floor(2.0**10 * math.sqrt(128.0 / (i + 0.5)) + 0.5))
    for i in range(32, 128)
}


def rsqrt_mantissa(m):
    y0 = SEED_TABLE[m >> 9]
    t0 = (m * y0 * y0) >> 16
    y1 = (y0 * (3 * 2**20 - t0)) >> 15
    t1 = (m * ((y1 * y1) >> 2)) >> 16
    y2 = (y1 * (3 * 2**30 - t1)) >> 19
    rcp = min((y2 + 2**10) >> 11, 2**18 - 1)
    sq = min((m * y2 + 2**25) >> 26, 2**18 - 1)
    return rcp, sq


def normalize(d):
    assert d >= 1
    b = d.bit_length()
    e = b - 16 if b % 2 == 0 else b - 15
    if e <= 0:
        m = d << -e
    else:
        m = (d + (1 << (e - 1))) >> e
    if m == 1 << 16:
        m = 1 << 14
        e += 2
    return m, e // 2


def rsqrt_unit(d):
    m, h = normalize(d)
    rcp, sq = rsqrt_mantissa(m)
    return rcp, sq, h


# factorization


def row_scale(r, rcp, h):
    """Window, reciprocal multiply, round and clip of one value, and whether it clipped."""
    q = h + 4
    if q >= 0:
        w, hit_w = sat(r >> q, 24)
    else:
        w, hit_w = sat(r << -q, 24)
    value, hit_v = sat((w * rcp + 2**20) >> 21, 20)
    return value, hit_w or hit_v


class Factor:
    def __init__(self, n, frac):
        self.n = n
        self.frac = frac
        self.shift = 1
        self.lfrac = 0
        self.status = DONE
        self.fail_col = 0
        self.sat = False
        self.internal = [[0] * n for _ in range(n)]
        self.l_out = np.zeros((n, n), dtype=np.int64)
        self.rcp = [0] * n
        self.exponent = [0] * n
        self.half_exp = [0] * n
        self.pivots = []
        self.xfrac = 0
        self.solutions = []

    def recip_word(self, j):
        return (self.rcp[j] & 0x3FFFF) | ((self.exponent[j] & 0xFF) << 24)

    @property
    def rows_written(self):
        return self.fail_col if self.status == NOT_PD else self.n

    @property
    def recips_written(self):
        return self.n if self.status != NOT_PD else 0


def factor(a_matrix, n, frac, epsilon):
    a = [[int(a_matrix[i][k]) for k in range(n)] for i in range(n)]
    result = Factor(n, frac)
    s = scale_shift(a, n)
    result.shift = s
    result.lfrac = 15 - s + frac // 2
    lp = result.internal
    threshold = epsilon << (30 - 2 * s)
    clipped = False

    for j in range(n):

        # pivot
        if j == 0:
            d = aligned(a[0][0], s)
        else:
            partial = sum(lp[j][k] * lp[j][k] for k in range(j - 1))
            p = sat(aligned(a[j][j], s) - partial, 48)[0]
            d = sat(p - lp[j][j - 1] * lp[j][j - 1], 48)[0]
        result.pivots.append(d)
        if not d > threshold:
            result.status = NOT_PD
            result.fail_col = j
            break

        # diagonal
        rcp, sq, h = rsqrt_unit(d)
        result.rcp[j] = rcp
        result.half_exp[j] = h
        result.exponent[j] = frac // 2 - s - h - 6
        if h >= 10:
            diagonal = sq << (h - 10)
        else:
            diagonal = (sq + (1 << (9 - h))) >> (10 - h)
        if diagonal > 2**19 - 1:
            diagonal = 2**19 - 1
            clipped = True
        lp[j][j] = diagonal

        # column below the diagonal
        q = h + 4
        for i in range(j + 1, n):
            dot = sum(lp[i][k] * lp[j][k] for k in range(j))
            r = sat(aligned(a[i][j], s) - dot, 48)[0]
            lp[i][j], hit = row_scale(r, rcp, h)
            clipped |= hit

    for i in range(result.rows_written):
        for k in range(i + 1):
            value, hit = sat((lp[i][k] + 8) >> 4, 16)
            clipped |= hit
            result.l_out[i][k] = value
    result.sat = clipped
    return result


# solve

RHS_ALIGN = 15
XFRAC_BIAS = 12
MAX_RHS = 4


def xfrac_of(shift, afrac, bfrac):
    return bfrac + 2 * shift - afrac - XFRAC_BIAS


def solve(result, b_vectors, bfrac):
    """Forward and back substitution on the internal factor, per right-hand side.

    Returns the INT16 solutions and sets result.sat on any clip.
    """
    n = result.n
    lp = result.internal
    clipped = False
    result.xfrac = xfrac_of(result.shift, result.frac, bfrac)
    result.forward = []
    result.back = []
    solutions = []
    for b in b_vectors:
        y = [0] * n
        for i in range(n):
            r = sat((int(b[i]) << RHS_ALIGN) - sum(lp[i][m] * y[m] for m in range(i)), 48)[0]
            y[i], hit = row_scale(r, result.rcp[i], result.half_exp[i])
            clipped |= hit
        x = [0] * n
        for i in reversed(range(n)):
            r = sat((y[i] << RHS_ALIGN) - sum(lp[m][i] * x[m] for m in range(i + 1, n)), 48)[0]
            x[i], hit = row_scale(r, result.rcp[i], result.half_exp[i])
            clipped |= hit
        out = []
        for i in range(n):
            value, hit = sat((x[i] + 8) >> 4, 16)
            clipped |= hit
            out.append(value)
        result.forward.append(y)
        result.back.append(x)
        solutions.append(out)
    result.sat = result.sat or clipped
    result.solutions = solutions
    return solutions


# descriptors and records


class Descriptor:
    def __init__(
        self,
        opcode=0,
        order=1,
        afrac=0,
        nrhs=0,
        bfrac=0,
        user_tag=0,
        a_addr=0,
        l_addr=0,
        b_addr=0,
        extra_word0=0,
        extra_word1=0,
        spare=(0, 0, 0),
    ):
        self.opcode = opcode
        self.order = order
        self.afrac = afrac
        self.nrhs = nrhs
        self.bfrac = bfrac
        self.user_tag = user_tag
        self.a_addr = a_addr
        self.l_addr = l_addr
        self.b_addr = b_addr
        self.extra_word0 = extra_word0
        self.extra_word1 = extra_word1
        self.spare = spare

    def words(self):
        word0 = (
            (self.opcode & 0xF)
            | (self.order & 0x1F) << 8
            | (self.afrac & 0xF) << 16
            | (self.nrhs & 0x7) << 20
            | (self.bfrac & 0xF) << 24
            | self.extra_word0
        )
        word1 = (self.user_tag & 0xFFFF) | (self.extra_word1 & 0xFFFF0000)
        return [word0, word1, self.a_addr, self.l_addr, self.b_addr, *self.spare]

    def to_bytes(self):
        return b"".join(w.to_bytes(4, "little") for w in self.words())

    @classmethod
    def from_bytes(cls, data):
        words = [int.from_bytes(data[4 * i : 4 * i + 4], "little") for i in range(8)]
        return cls(
            opcode=words[0] & 0xF,
            order=(words[0] >> 8) & 0x1F,
            afrac=(words[0] >> 16) & 0xF,
            nrhs=(words[0] >> 20) & 0x7,
            bfrac=(words[0] >> 24) & 0xF,
            user_tag=words[1] & 0xFFFF,
            a_addr=words[2],
            l_addr=words[3],
            b_addr=words[4],
        )


def a_bytes(n):
    return n * (n + 1)


def recip_offset(n):
    return round_up(a_bytes(n), 32)


def l_bytes(n):
    return recip_offset(n) + 4 * n


def inside(start, end, win_base, win_limit):
    return start >= win_base and end <= win_limit


def b_bytes(desc):
    return 32 * desc.nrhs if desc.opcode == 1 else 0


def check_descriptor(desc, win_base, win_limit):
    if desc.opcode not in (0, 1):
        return BAD_DESC
    if desc.opcode == 1 and (not 1 <= desc.nrhs <= MAX_RHS or desc.b_addr % 32):
        return BAD_DESC
    if desc.order == 0 or desc.order > MAX_ORDER:
        return BAD_DESC
    if desc.afrac % 2 or desc.afrac > 14:
        return BAD_DESC
    if desc.a_addr % 32 or desc.l_addr % 32:
        return BAD_DESC
    n = desc.order
    if not inside(desc.a_addr, desc.a_addr + a_bytes(n), win_base, win_limit):
        return WINDOW_ERR
    if not inside(desc.l_addr, desc.l_addr + l_bytes(n), win_base, win_limit):
        return WINDOW_ERR
    if desc.opcode == 1 and not inside(desc.b_addr, desc.b_addr + b_bytes(desc), win_base, win_limit):
        return WINDOW_ERR
    return None


def record_words(phase, status, sat_flag, fail_col, lfrac, user_tag, xfrac=0):
    if status in (READ_ERR, WINDOW_ERR, BAD_DESC):
        sat_flag = False
        lfrac = 0
        xfrac = 0
    if status != NOT_PD:
        fail_col = 0
    word0 = (
        (phase & 1)
        | (status & 0x7) << 4
        | int(bool(sat_flag)) << 7
        | (fail_col & 0xF) << 8
        | (lfrac & 0x1F) << 16
    )
    word1 = (user_tag & 0xFFFF) | (xfrac & 0xFF) << 16
    return [word0, word1, 0, 0, 0, 0, 0, 0]


def record_bytes(words):
    return b"".join(w.to_bytes(4, "little") for w in words)


def decode_record(data):
    word0 = int.from_bytes(data[0:4], "little")
    return {
        "phase": word0 & 1,
        "status": (word0 >> 4) & 0x7,
        "sat": (word0 >> 7) & 1,
        "fail_col": (word0 >> 8) & 0xF,
        "lfrac": (word0 >> 16) & 0x1F,
        "user_tag": int.from_bytes(data[4:8], "little") & 0xFFFF,
        "xfrac": to_signed(int.from_bytes(data[4:8], "little") >> 16, 8),
        "raw": [int.from_bytes(data[4 * i : 4 * i + 4], "little") for i in range(8)],
    }


# matrices in memory


def pack_a(a_matrix, n):
    data = bytearray(a_bytes(n))
    for i in range(n):
        for k in range(i + 1):
            offset = i * (i + 1) + 2 * k
            data[offset : offset + 2] = int(a_matrix[i][k]).to_bytes(
                2, "little", signed=True
            )
    return bytes(data)


def unpack_a(data, n):
    a = np.zeros((n, n), dtype=np.int64)
    for i in range(n):
        for k in range(i + 1):
            offset = i * (i + 1) + 2 * k
            value = int.from_bytes(data[offset : offset + 2], "little", signed=True)
            a[i][k] = value
            a[k][i] = value
    return a


def pack_b(vector):
    return b"".join(int(v).to_bytes(2, "little", signed=True) for v in vector)


def unpack_b(data, n):
    return [int.from_bytes(data[2 * i : 2 * i + 2], "little", signed=True) for i in range(n)]


class Job:
    def __init__(self, desc, status, result, writes):
        self.desc = desc
        self.status = status
        self.result = result
        self.writes = writes

    def record(self, phase):
        r = self.result
        if r is None:
            return record_words(phase, self.status, False, 0, 0, self.desc.user_tag)
        xfrac = r.xfrac if self.desc.opcode == 1 else 0
        return record_words(
            phase, self.status, r.sat, r.fail_col, r.lfrac, self.desc.user_tag, xfrac
        )


def run_job(desc, read_memory, win_base, win_limit, epsilon, read_error=False,
            write_error=False):
    """Expected status, factor and data writes {address: byte} of one descriptor.

    read_memory(address, length) returns bytes of system memory.
    """
    error = check_descriptor(desc, win_base, win_limit)
    if error is not None:
        return Job(desc, error, None, {})
    if read_error:
        return Job(desc, READ_ERR, None, {})
    n = desc.order
    a = unpack_a(read_memory(desc.a_addr, a_bytes(n)), n)
    result = factor(a, n, desc.afrac, epsilon)
    writes = {}
    for i in range(result.rows_written):
        for k in range(i + 1):
            address = desc.l_addr + i * (i + 1) + 2 * k
            value = int(result.l_out[i][k]).to_bytes(2, "little", signed=True)
            writes[address] = value[0]
            writes[address + 1] = value[1]
    for j in range(result.recips_written):
        address = desc.l_addr + recip_offset(n) + 4 * j
        for b, value in enumerate(result.recip_word(j).to_bytes(4, "little")):
            writes[address + b] = value
    if desc.opcode == 1:
        result.xfrac = xfrac_of(result.shift, desc.afrac, desc.bfrac)
        if result.status == DONE:
            b_vectors = [unpack_b(read_memory(desc.b_addr + 32 * k, 2 * n), n)
                         for k in range(desc.nrhs)]
            for k, x in enumerate(solve(result, b_vectors, desc.bfrac)):
                for i, value in enumerate(x):
                    address = desc.b_addr + 32 * k + 2 * i
                    data = int(value).to_bytes(2, "little", signed=True)
                    writes[address] = data[0]
                    writes[address + 1] = data[1]
    status = WRITE_ERR if write_error else result.status
    return Job(desc, status, result, writes)


# random matrices


def random_spd(rng, n, diagonal_max=None, spread=1.0):
    """INT16 symmetric matrix from B B^T plus a ridge, scaled to diagonal_max.

    spread near 0 gives an ill-conditioned matrix, 1 a well-conditioned one.
    """
    if diagonal_max is None:
        diagonal_max = int(round(2 ** rng.uniform(1.0, 15.0)))
        diagonal_max = min(max(diagonal_max, 1), 32767)
    b = rng.standard_normal((n, n))
    m = b @ b.T + n * spread * np.eye(n)
    m *= diagonal_max / np.max(np.diag(m))
    a = np.clip(np.round(m), -32768, 32767).astype(np.int64)
    return np.tril(a) + np.tril(a, -1).T


def clearly_spd(a, margin=0.25):
    return bool(np.linalg.eigvalsh(a.astype(np.float64)).min() > margin)


# ring of one client


class Ring:
    def __init__(self, base, size):
        self.base = base
        self.size = size
        self.fetch = 0
        self.phase = 1

    def entry_address(self, index):
        return self.base + RING_ENTRY_BYTES * index

    def take(self):
        index = self.fetch
        phase = self.phase
        self.fetch += 1
        if self.fetch == self.size:
            self.fetch = 0
            self.phase ^= 1
        return index, phase


# register file


class ClientRegs:
    def __init__(self):
        self.enable = 0
        self.drained = 1
        self.halted = 0
        self.halt_cause = 0
        self.ring_base = 0
        self.ring_size = 0
        self.head = 0
        self.tail = 0
        self.win_base = 0
        self.win_limit = 0
        self.weight = 1
        self.epsilon = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.fail_index = 0
        self.phase = 1
        self.fetch = 0
        self.was_enabled = False

    def status_word(self):
        return (
            self.enable
            | self.drained << 1
            | self.halted << 2
            | (self.halt_cause & 0x3) << 4
        )

    def irq_line(self):
        return int(bool(self.irq_status & self.irq_enable))

    def ring_in_window(self):
        end = self.ring_base + RING_ENTRY_BYTES * self.ring_size
        return inside(self.ring_base, end, self.win_base, self.win_limit)

    def restart_ring(self):
        self.head = 0
        self.tail = 0
        self.fetch = 0
        self.phase = 1
        self.halted = 0
        self.halt_cause = 0
        self.fail_index = 0


def config_value(dot_units=DOT_UNITS):
    if dot_units not in DOT_UNIT_COUNTS:
        raise ValueError(f"{dot_units} dot units, the block is built with {DOT_UNIT_COUNTS}")
    return CONFIG_VALUE & ~CONFIG_DOT_MASK | dot_units << CONFIG_DOT_SHIFT


class RegisterModel:
    """Reset values and access rules of the APB registers.

    The model does not run jobs. Hardware events (records, drain) are applied
    by the caller through the event methods.
    """

    def __init__(self, inst_id=0, dot_units=DOT_UNITS):
        self.inst_id = inst_id
        self.dot_units = dot_units
        self.reset()

    def reset(self):
        self.clients = [ClientRegs() for _ in range(NUM_CLIENTS)]

    def irq_lines(self):
        return sum(c.irq_line() << i for i, c in enumerate(self.clients))

    @staticmethod
    def decode(address):
        if address < CLIENT_BASE:
            return None, address
        if address > 0x1FF:
            return None, None
        client = (address - CLIENT_BASE) // CLIENT_STRIDE
        return client, (address - CLIENT_BASE) % CLIENT_STRIDE

    def read(self, address, privileged=False):
        client, offset = self.decode(address)
        if client is None:
            value = {
                REG_ID: ID_VALUE,
                REG_INSTANCE: self.inst_id & 0xFF,
                REG_CONFIG: config_value(self.dot_units),
                REG_IRQ_SUMMARY: self.irq_lines(),
            }.get(offset)
            return (0, True) if value is None else (value, False)
        c = self.clients[client]
        value = {
            CTRL: c.enable,
            STATUS: c.status_word(),
            RING_BASE: c.ring_base,
            RING_SIZE: c.ring_size,
            HEAD: c.head,
            TAIL: c.tail,
            WIN_BASE: c.win_base,
            WIN_LIMIT: c.win_limit,
            WEIGHT: c.weight,
            EPSILON: c.epsilon,
            IRQ_STATUS: c.irq_status,
            IRQ_ENABLE: c.irq_enable,
            FAIL_INDEX: c.fail_index,
        }.get(offset)
        return (0, True) if value is None else (value, False)

    def write(self, address, data, strobe=0xF, privileged=False):
        client, offset = self.decode(address)
        if strobe != 0xF or client is None:
            return True
        c = self.clients[client]

        if offset in (RING_BASE, RING_SIZE, WIN_BASE, WIN_LIMIT) and not c.drained:
            return True
        if offset in (WIN_BASE, WIN_LIMIT, WEIGHT) and not privileged:
            return True

        if offset == CTRL:
            if data & 1:
                if c.enable or not c.drained or not c.ring_in_window():
                    return True
                c.enable = 1
                c.drained = 0
                c.was_enabled = True
                c.halted = 0
                c.halt_cause = 0
            else:
                c.enable = 0
            return False
        if offset == RING_BASE:
            c.ring_base = data & ~0x1F & 0xFFFFFFFF
            c.restart_ring()
            return False
        if offset == RING_SIZE:
            if not 2 <= data <= 4096:
                return True
            c.ring_size = data
            c.restart_ring()
            return False
        if offset == TAIL:
            if data >= c.ring_size:
                return True
            c.tail = data & 0xFFF
            return False
        if offset == WIN_BASE:
            c.win_base = data & ~0x1F & 0xFFFFFFFF
            return False
        if offset == WIN_LIMIT:
            c.win_limit = data & ~0x1F & 0xFFFFFFFF
            return False
        if offset == WEIGHT:
            if not 1 <= data <= 15:
                return True
            c.weight = data
            return False
        if offset == EPSILON:
            c.epsilon = data & 0xFFFF
            return False
        if offset == IRQ_STATUS:
            c.irq_status &= ~data & 0x7
            return False
        if offset == IRQ_ENABLE:
            c.irq_enable = data & 0x7
            return False
        return True

    # hardware events

    def record_returned(self, client, count=1):
        c = self.clients[client]
        c.head = (c.head + count) % max(c.ring_size, 1)
        c.irq_status |= IRQ_DONE

    def halt(self, client, cause, fail_index):
        """The client stops on a descriptor read error (1) or a record write error (2)."""
        c = self.clients[client]
        c.enable = 0
        if c.halted:
            return
        c.halted = 1
        c.halt_cause = cause
        c.fail_index = fail_index
        c.irq_status |= IRQ_ERROR

    def became_drained(self, client):
        c = self.clients[client]
        c.drained = 1
        if c.was_enabled:
            c.irq_status |= IRQ_DRAINED
        c.was_enabled = False
