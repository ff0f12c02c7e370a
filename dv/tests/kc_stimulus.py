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


def spd_with_condition(rng, n, condition, diagonal_max=None, tries=50):
    """INT16 SPD matrix with 2-norm condition number at most condition, or None."""
    for _ in range(tries):
        top = diagonal_max or int(2 ** rng.uniform(10.0, 15.0))
        q, _ = np.linalg.qr(rng.standard_normal((n, n)))
        spectrum = np.exp(rng.uniform(np.log(1.0 / condition), 0.0, n))
        spectrum[0] = 1.0
        if n > 1:
            spectrum[-1] = 1.0 / condition
        m = (q * spectrum) @ q.T
        m *= min(top, 32767) / np.max(np.diag(m))
        a = np.clip(np.round(m), -32768, 32767).astype(np.int64)
        a = np.tril(a) + np.tril(a, -1).T
        eig = np.linalg.eigvalsh(a.astype(np.float64))
        if eig.min() > 0.25 and eig.max() / eig.min() <= condition:
            return a
    return None


def solve_bound(l_out, lfrac, b, bfrac, xfrac, shift, afrac, x_out):
    """Deviation of x_out from the float64 solve on the returned L, and its allowed bound in LSB."""
    from scipy.linalg import solve_triangular

    n = len(b)
    l_real = np.tril(np.asarray(l_out, dtype=np.float64)[:n, :n]) * 2.0**-lfrac
    b_real = np.asarray(b, dtype=np.float64) * 2.0**-bfrac
    y = solve_triangular(l_real, b_real, lower=True)
    x = solve_triangular(l_real.T, y, lower=False)
    half = 2.0 ** -(lfrac + 1)
    diag = np.diag(l_real)
    spread = np.tril(np.full((n, n), half))
    spread[np.diag_indices(n)] = half + 2.0**-14 * diag
    step_y = 0.625 * 2.0 ** -(bfrac + shift - afrac // 2 - 4)
    step_x = 0.625 * 2.0 ** -(xfrac + 4)
    inverse = np.abs(solve_triangular(l_real, np.eye(n), lower=True))
    grow_y = inverse @ (spread @ np.abs(y) + diag * step_y)
    grow_x = inverse.T @ (grow_y + spread.T @ np.abs(x) + diag * step_x)
    bound = 2.0**xfrac * grow_x + 1.0
    error = np.abs(np.asarray(x_out, dtype=np.float64) - 2.0**xfrac * x)
    return error, bound


def spd_jobs(env, rng, allocator, orders, tag_base, epsilon=0):
    descs = []
    for index, n in enumerate(orders):
        frac = 2 * int(rng.integers(0, 8))
        a = good_spd(rng, int(n), frac, epsilon=epsilon)
        descs.append(place(env, allocator, a, frac, tag_base + index))
    return descs
