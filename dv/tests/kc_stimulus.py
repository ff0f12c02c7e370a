import numpy as np

import kc_model as km
from kc_env import JOB_STRIDE, MEM_BASE, MEM_SIZE, RING_AREA, JobSlot

WINDOW_BYTES = MEM_SIZE // km.NUM_CLIENTS
SLOTS_PER_WINDOW = (WINDOW_BYTES - RING_AREA) // JOB_STRIDE


class Allocator:
    """Job slots from first on, reused from the start after count slots."""

    def __init__(self, first=0, count=None):
        self.first = first
        self.count = count
        self.next = first

    def take(self):
        slot = JobSlot(self.next)
        self.next += 1
        if self.count is not None and self.next == self.first + self.count:
            self.next = self.first
        return slot


def window(client):
    base = MEM_BASE + WINDOW_BYTES * client
    return base, base + WINDOW_BYTES


def window_allocator(client):
    return Allocator(WINDOW_BYTES // JOB_STRIDE * client, SLOTS_PER_WINDOW)


def good_spd(rng, n, frac, diagonal_max=None, epsilon=0, tries=200):
    for _ in range(tries):
        a = km.random_spd(rng, n, diagonal_max, spread=rng.uniform(0.2, 1.0))
        if km.clearly_spd(a) and km.factor(a, n, frac, epsilon).status == km.DONE:
            return a
    raise RuntimeError(f"no SPD matrix of order {n}")


def place(env, allocator, a, frac, tag, **fields):
    n = a.shape[0]
    slot = allocator.take()
    env.write_memory(slot.a_addr, km.pack_a(a, n))
    return km.Descriptor(order=n, afrac=frac, user_tag=tag, a_addr=slot.a_addr,
                         l_addr=slot.l_addr, **fields)


def fail_at(rng, n, column, frac=0, margin=1, epsilon=0):
    """SPD matrix whose pivot at column is pushed just below zero by a_jj.

    Row 0 holds the largest diagonal, so lowering a_jj leaves the shift alone.
    """
    for _ in range(200):
        a = km.random_spd(rng, n, spread=rng.uniform(0.3, 1.0))
        if column > 0:
            a[0][0] = max(int(np.max(np.diag(a))), int(a[0][0]))
        if not km.clearly_spd(a):
            continue
        base = km.factor(a, n, frac, 0)
        if base.status != km.DONE:
            continue
        unit = 1 << (38 - 2 * base.shift)
        d = base.pivots[column]
        lowered = int(a[column][column]) - (d // unit + margin)
        if lowered < -32768:
            continue
        a[column][column] = lowered
        result = km.factor(a, n, frac, epsilon)
        if result.status == km.NOT_PD and result.fail_col == column:
            return a
    raise RuntimeError(f"no matrix failing at column {column}")


def kms_matrix(n, rho, diagonal):
    index = np.arange(n)
    m = rho ** np.abs(index[:, None] - index[None, :]) * diagonal
    return np.round(m).astype(np.int64)


def random_fields(rng):
    junk0 = int(rng.integers(0, 16)) << 4 | int(rng.integers(0, 8)) << 13
    junk0 |= int(rng.integers(0, 2)) << 23 | int(rng.integers(0, 16)) << 28
    return {
        "nrhs": int(rng.integers(0, 8)),
        "bfrac": int(rng.integers(0, 16)),
        "b_addr": int(rng.integers(0, 1 << 32)),
        "extra_word0": junk0,
        "extra_word1": int(rng.integers(0, 1 << 16)) << 16,
        "spare": tuple(int(v) for v in rng.integers(0, 1 << 32, 3)),
    }


def spd_jobs(env, rng, allocator, orders, tag_base, epsilon=0):
    descs = []
    for index, n in enumerate(orders):
        frac = 2 * int(rng.integers(0, 8))
        a = good_spd(rng, int(n), frac, epsilon=epsilon)
        descs.append(place(env, allocator, a, frac, tag_base + index))
    return descs
