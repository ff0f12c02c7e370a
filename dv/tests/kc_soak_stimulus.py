import numpy as np

import kc_model as km
import kc_soak as soak
import kc_stimulus as st
from kc_env import BEAT, JOB_STRIDE, MEM_BASE, RING_AREA
from kc_soak import DECERR, SLVERR, Plan

# window layout of one client
JOB_SLOTS = 56
SCRATCH = RING_AREA + JOB_STRIDE * JOB_SLOTS
WINDOW_TOP = SCRATCH + 0x800
B_OFFSET = 0x380

FACTOR = "factor"
SOLVE = "solve"
FAIL_LAST = "fail_last"
FAIL_COLUMN = "fail_column"
EPS_AT = "eps_at"
EPS_ABOVE = "eps_above"
EPS_NEAR = "eps_near"
READ_A = "read_a"
READ_B = "read_b"
WRITE_DATA = "write_data"
BAD_DESC = "bad_desc"
WINDOW_ERR = "window_err"

# every seed carries each of these at least once
REQUIRED_FLAVORS = [
    (SOLVE, None), (SOLVE, None), (FAIL_LAST, None), (EPS_AT, None), (EPS_ABOVE, None),
    (READ_A, SLVERR), (READ_A, DECERR), (READ_B, SLVERR), (READ_B, DECERR),
    (WRITE_DATA, SLVERR), (WRITE_DATA, DECERR), (BAD_DESC, None), (WINDOW_ERR, None),
]

# drawn for the other jobs
RANDOM_FLAVORS = [
    (FACTOR, 40), (SOLVE, 20), (FAIL_LAST, 3), (FAIL_COLUMN, 4), (EPS_AT, 3), (EPS_ABOVE, 3),
    (EPS_NEAR, 4), (READ_A, 3), (READ_B, 2), (WRITE_DATA, 4), (BAD_DESC, 4), (WINDOW_ERR, 4),
]

EPS_FLAVORS = (EPS_AT, EPS_ABOVE, EPS_NEAR)


def plan_jobs(rng, clients, jobs_per_client):
    return soak.plan_jobs(rng, clients, jobs_per_client, RANDOM_FLAVORS, REQUIRED_FLAVORS, (READ_A, READ_B, WRITE_DATA))


def window_of(client):
    base = st.window(client)[0]
    return base, base + WINDOW_TOP


def allocator_of(client):
    return st.Allocator(st.WINDOW_BYTES // JOB_STRIDE * client, JOB_SLOTS)


def even_frac(rng):
    return 2 * int(rng.integers(0, 8))


def decoupled(rng, n, column, value, frac, eps):
    """Matrix whose row and column `column` are zero apart from a diagonal of value.

    The pivot of that column is then exactly value << (38 - 2s), so a value of
    EPSILON / 256 sits exactly at the threshold.
    """
    for _ in range(100):
        a = st.good_spd(rng, n, frac, epsilon=eps)
        a[column, :] = 0
        a[:, column] = 0
        a[column][column] = value
        result = km.factor(a, n, frac, eps)
        at = result.status == km.NOT_PD and result.fail_col == column
        passed = result.status == km.DONE
        if (value << 8) <= eps and at or (value << 8) > eps and passed:
            return a
    raise RuntimeError(f"no decoupled matrix at column {column}")


def near_threshold(rng, n, column, frac, eps, above):
    """Matrix whose pivot at column lies within one LSB of A above or below the threshold."""
    for _ in range(200):
        a = km.random_spd(rng, n, spread=rng.uniform(0.3, 1.0))
        a[0][0] = max(int(np.max(np.diag(a))), int(a[0][0]))
        if not km.clearly_spd(a):
            continue
        base = km.factor(a, n, frac, 0)
        if base.status != km.DONE:
            continue
        unit = 1 << (38 - 2 * base.shift)
        threshold = eps << (30 - 2 * base.shift)
        d = base.pivots[column]
        delta = (d - threshold) // unit
        if above and d - delta * unit == threshold:
            delta -= 1
        if not above:
            delta += 1
        lowered = int(a[column][column]) - delta
        if delta < 0 or lowered < -32768:
            continue
        a[column][column] = lowered
        result = km.factor(a, n, frac, eps)
        if above and (result.status == km.DONE or result.fail_col > column):
            return a
        if not above and result.status == km.NOT_PD and result.fail_col == column:
            return a
    return None


def matrix_for(rng, flavor, n, frac, eps):
    if flavor in (FAIL_LAST, FAIL_COLUMN) and n > 1:
        # a margin of 0 leaves the pivot at or just above zero, which fails only under a threshold
        column = n - 1 if flavor == FAIL_LAST else int(rng.integers(0, n))
        margin = int(rng.integers(0 if eps else 1, 3))
        return st.fail_at(rng, n, column, frac, margin=margin, epsilon=eps)
    if flavor in (EPS_AT, EPS_ABOVE):
        value = eps >> 8
        if flavor == EPS_ABOVE:
            value += 1
        return decoupled(rng, n, int(rng.integers(0, n)), value, frac, eps)
    if flavor == EPS_NEAR and n > 1:
        a = near_threshold(rng, n, int(rng.integers(1, n)), frac, eps, bool(rng.integers(0, 2)))
        if a is not None:
            return a
    if rng.integers(0, 4) == 0:
        a = st.spd_with_condition(rng, n, float(10 ** rng.uniform(0.0, 3.0)))
        if a is not None and km.factor(a, n, frac, eps).status == km.DONE:
            return a
    return st.good_spd(rng, n, frac, epsilon=eps)


def right_hand_sides(rng, n, nrhs):
    top = int(2 ** rng.uniform(0.0, 15.0))
    return [np.clip(rng.integers(-top, top + 1, n), -32768, 32767) for _ in range(nrhs)]


def scratch_descriptor(rng, client, tag):
    """A descriptor that must end BAD_DESC or WINDOW_ERR, with every range in the scratch area."""
    base, limit = window_of(client)
    scratch = base + SCRATCH
    n = int(rng.integers(1, 17))
    desc = km.Descriptor(order=n, afrac=even_frac(rng), user_tag=tag, a_addr=scratch,
                         l_addr=scratch + 0x200, b_addr=scratch + B_OFFSET,
                         nrhs=int(rng.integers(1, 5)), bfrac=int(rng.integers(0, 16)),
                         opcode=int(rng.integers(0, 2)))
    return desc, n, scratch, limit


def bad_descriptor(rng, client, tag):
    desc, n, scratch, limit = scratch_descriptor(rng, client, tag)
    kind = int(rng.integers(0, 9))
    if kind == 0:
        desc.opcode = int(rng.integers(2, 16))
    elif kind == 1:
        desc.order = 0 if rng.integers(0, 2) else int(rng.integers(17, 32))
    elif kind == 2:
        desc.afrac = int(rng.integers(0, 8)) * 2 + 1
    elif kind == 3:
        desc.a_addr += int(rng.integers(1, 32))
    elif kind == 4:
        desc.l_addr += int(rng.integers(1, 32))
    elif kind == 5:
        desc.opcode = 1
        desc.nrhs = 0 if rng.integers(0, 2) else int(rng.integers(5, 8))
    elif kind == 6:
        desc.opcode = 1
        desc.b_addr += 2 * int(rng.integers(1, 16))
    elif kind == 7:
        # bad ahead of a range outside the window
        desc.order = 17
        desc.l_addr = limit - 32
    else:
        desc.afrac = 15
        desc.a_addr = 0xFFFF_FFE0
    return desc


def window_descriptor(rng, client, tag):
    desc, n, scratch, limit = scratch_descriptor(rng, client, tag)
    base = limit - WINDOW_TOP
    kind = int(rng.integers(0, 5))
    if kind == 0:
        n = max(n, 6)
        desc.order = n
        desc.a_addr = limit - BEAT * int(rng.integers(1, (km.a_bytes(n) - 1) // BEAT + 1))
    elif kind == 1:
        desc.l_addr = limit - BEAT * int(rng.integers(1, (km.l_bytes(n) - 1) // BEAT + 1))
    elif kind == 2:
        # wholly below the window, so the range stays clear of the ring at its base
        if rng.integers(0, 2):
            desc.a_addr = base - km.round_up(km.a_bytes(n), BEAT) - BEAT * int(rng.integers(0, 4))
        else:
            desc.l_addr = base - km.round_up(km.l_bytes(n), BEAT) - BEAT * int(rng.integers(0, 4))
    elif kind == 3:
        desc.opcode = 1
        desc.nrhs = int(rng.integers(1, 5))
        desc.b_addr = limit - BEAT * int(rng.integers(0, desc.nrhs))
    else:
        desc.a_addr = 0xFFFF_FFE0
    return desc


def written_beats(writes):
    """Strobe mask and data of every beat in a job's expected writes."""
    beats = {}
    for address, value in writes.items():
        beat = address & ~(BEAT - 1)
        mask, data = beats.get(beat, (0, bytearray(BEAT)))
        mask |= 1 << (address - beat)
        data[address - beat] = value
        beats[beat] = (mask, data)
    return beats


def describe_window(client):
    base, limit = window_of(client)
    return f"0x{base - MEM_BASE:05x}-0x{limit - MEM_BASE:05x}"
