#!/usr/bin/env python3
import argparse
import math
import sys

import numpy as np

import kc_qr_model as qm

# returned R, z and residual may differ from float64 by this many units of
# their last place, and x by this fraction of its first-order error bound
LSB_TOLERANCE = 2.0
X_TOLERANCE = 1.0


class Tally:
    """Failures of one check, of which the first few are printed, and the worst value of each error."""

    def __init__(self):
        self.errors = 0
        self.worst = {}

    def track(self, **values):
        for name, value in values.items():
            self.worst[name] = max(self.worst.get(name, 0.0), value)

    def fail(self, message):
        self.errors += 1
        if self.errors <= 5:
            print(message)


def check_rsqrt(rng):
    tally = Tally()
    samples = [1, 2, 3, 4, 5, 2**16 - 1, 2**16, 2**47 - 1, 2**48 - 1, 2**48, 2**49 + 1, 2**56 - 1, 2**60 + 7]
    samples += [int(v) for v in rng.integers(1, 2**20, 3000)]
    samples += [int(v) for v in rng.integers(1, 2**62, 3000)]
    for d in samples:
        y, h, sq = qm.rsqrt(d)
        error_y = abs(y * 2.0 ** (-30 - h) * math.sqrt(d) - 1.0)
        error_sq = abs(sq * 2.0 ** (h - 10) / math.sqrt(d) - 1.0)
        tally.track(y=error_y, sq=error_sq)
        if error_y > 2.0**-20 or error_sq > 2.0**-15:
            tally.fail(f"rsqrt d={d}: y {y} h {h} sq {sq}, errors {error_y:.2e} {error_sq:.2e}")
    print(f"rsqrt: {len(samples)} inputs, worst relative error y {tally.worst['y']:.2e}, SQ {tally.worst['sq']:.2e}")
    return tally.errors


def float_reference(a, b):
    """R with a positive diagonal, z = Q^T b and the residual norm, in float64."""
    a = np.asarray(a, dtype=np.float64)
    b = np.asarray(b, dtype=np.float64)
    m, n = a.shape
    q, r = np.linalg.qr(a, mode="complete")
    signs = np.where(np.diag(r) < 0, -1.0, 1.0)
    r = r[:n] * signs[:, None]
    z = (q.T @ b)[:n] * signs
    residual = np.linalg.norm((q.T @ b)[n:])
    return r, z, residual


def compare_problem(a, b, label, opcode=1):
    """Errors of the model's returned values against float64, in units of the last place."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    n = a.shape[1]
    problem = qm.solve_problem(a, b, opcode)
    if problem.status != qm.DONE:
        return None, problem
    r, z, residual = float_reference(a, b)
    unit = 2.0**problem.r_exp
    returned_r = np.array([[problem.r_out[j][k] for k in range(n)] for j in range(n)], dtype=np.float64)
    returned_z = np.array([problem.r_out[j][qm.RHS_ELEMENT] for j in range(n)], dtype=np.float64)
    worst = max(
        np.max(np.abs(np.triu(returned_r) - r / unit)),
        np.max(np.abs(returned_z - z / unit)),
        abs(problem.residual - residual / unit),
    )
    x_error = 0.0
    if opcode == 1:
        # one unit of R and z in error moves x by up to sqrt(n) (1 + |x|) / sigma_min
        # to first order, and the returned x adds one unit of its own
        x = np.linalg.lstsq(a.astype(np.float64), b.astype(np.float64), rcond=None)[0]
        sigma_min = np.linalg.svd(a.astype(np.float64), compute_uv=False)[-1]
        bound = math.sqrt(n) * (1.0 + np.max(np.abs(x))) * 2.0**problem.r_exp / sigma_min + 2.0**problem.x_exp
        x_error = np.max(np.abs(np.array(problem.x_out) * 2.0**problem.x_exp - x)) / bound
    return (worst, x_error), problem


def check_random(rng, count):
    tally = Tally()
    checked = 0
    while checked < count:
        n = int(rng.integers(1, 9))
        m = int(rng.choice([n, n + 1, 9, 16, 17, 33, 63, 64])) if n <= 9 else 64
        m = max(m, n)
        top = int(2 ** rng.uniform(1.0, 15.0))
        a = np.clip(np.round(rng.standard_normal((m, n)) * top / 3), -32768, 32767).astype(np.int64)
        b = np.clip(np.round(rng.standard_normal(m) * top / 3), -32768, 32767).astype(np.int64)
        if np.linalg.matrix_rank(a.astype(np.float64)) < n or np.linalg.cond(a.astype(np.float64)) > 1e3:
            continue
        result, problem = compare_problem(a, b, f"random {m}x{n}")
        if result is None:
            tally.fail(f"random {m}x{n}: {qm.STATUS_NAMES[problem.status]} at {problem.fail_col} on a full-rank matrix")
            continue
        checked += 1
        error, x_error = result
        tally.track(r=error, x=x_error)
        if error > LSB_TOLERANCE or x_error > X_TOLERANCE or problem.sat:
            tally.fail(f"random {m}x{n}: R error {error:.2f} LSB, x error {x_error:.2f}, sat {problem.sat}")
    print(
        f"random: {checked} problems, worst R/z/residual error {tally.worst['r']:.2f} LSB, "
        f"worst x error {tally.worst['x']:.2f} of its bound"
    )
    return tally.errors


def expect(condition, message):
    if not condition:
        print(message)
        return 1
    return 0


def check_cases():
    errors = 0

    # small elements keep their bits
    problem = qm.solve_problem([[3, 1], [4, 2]], [1, -1], 1)
    exact_r = {(0, 0): 5.0, (0, 1): 2.2, (1, 1): 0.4}
    for (j, k), value in exact_r.items():
        seen = problem.r_out[j][k] * 2.0**problem.r_exp
        errors += expect(abs(seen - value) <= LSB_TOLERANCE * 2.0**problem.r_exp, f"QR-01: R_{j}{k} {seen}, exact {value}")
    errors += expect(problem.r_out[1][1] >= 1 << 10, f"QR-01: R_11 returned as {problem.r_out[1][1]}, bits lost")
    x = [v * 2.0**problem.x_exp for v in problem.x_out]
    errors += expect(np.allclose(x, [1.5, -3.5], atol=2.0**problem.x_exp), f"QR-01: x {x}, exact [1.5, -3.5]")
    errors += expect(problem.status == qm.DONE and not problem.sat and problem.residual == 0, "QR-01: record fields")

    # a column of norm just below 2^16
    column = [32767, 32767, 32767, 32767, 462]
    problem = qm.solve_problem([[v] for v in column], [0] * 5, 0)
    norm = math.sqrt(sum(v * v for v in column))
    seen = problem.r_out[0][0] * 2.0**problem.r_exp
    errors += expect(not problem.sat and problem.r_out[0][0] < 32767, f"QR-05: R_00 {problem.r_out[0][0]} sat {problem.sat}")
    errors += expect(abs(seen - norm) <= LSB_TOLERANCE * 2.0**problem.r_exp, f"QR-05: R_00 {seen}, exact {norm}")

    # rank rules
    for m, n in ((1, 2), (3, 8), (7, 8)):
        a = np.arange(1, m * n + 1).reshape(m, n) % 7 + 1
        problem = qm.solve_problem(a, np.ones(m), 1)
        errors += expect(problem.status == qm.RANK_DEF, f"m {m} < n {n}: {qm.STATUS_NAMES[problem.status]}")
        errors += expect(problem.x_exp == 0 and problem.x_out == [0] * n, f"m {m} < n {n}: x computed")
    a = np.array([[1, 0, 2], [3, 0, 4], [5, 0, 7], [2, 0, 1]])
    problem = qm.solve_problem(a, [1, 2, 3, 4])
    errors += expect(problem.status == qm.RANK_DEF and problem.fail_col == 1, "zero column: wrong rank column")
    errors += expect(all(v == 0 for v in problem.r_out[1]), f"zero column: empty row {problem.r_out[1]}")
    problem = qm.solve_problem(np.zeros((4, 3), dtype=np.int64), [0, 0, 0, 0])
    errors += expect(problem.status == qm.RANK_DEF and problem.fail_col == 0 and problem.r_exp == -25,
                     f"all zero: fail col {problem.fail_col} r_exp {problem.r_exp}")
    problem = qm.solve_problem(np.zeros((4, 2), dtype=np.int64), [3, 0, 4, 0])
    residual = problem.residual * 2.0**problem.r_exp
    errors += expect(abs(residual - 5.0) <= 2.0**problem.r_exp, f"zero A: residual {residual}, exact 5")

    # threshold in units of one LSB of A
    a = np.array([[10, 0], [0, 3], [0, 0]])
    for epsilon, status in ((2, qm.DONE), (3, qm.RANK_DEF), (9, qm.RANK_DEF)):
        problem = qm.solve_problem(a, [1, 1, 1], 0, epsilon)
        errors += expect(problem.status == status and problem.fail_col == (1 if status else 0),
                         f"EPSILON {epsilon}: {qm.STATUS_NAMES[problem.status]} at {problem.fail_col}")

    # descriptor rules
    good = dict(opcode=1, rows=4, cols=3, a_addr=0x1000, r_addr=0x2000, x_addr=0x3000)
    for change, status in (
        ({}, None),
        ({"opcode": 2}, qm.BAD_DESC),
        ({"rows": 0}, qm.BAD_DESC),
        ({"rows": 65}, qm.BAD_DESC),
        ({"cols": 0}, qm.BAD_DESC),
        ({"cols": 9}, qm.BAD_DESC),
        ({"a_addr": 0x1010}, qm.BAD_DESC),
        ({"r_addr": 0x2004}, qm.BAD_DESC),
        ({"x_addr": 0x3002}, qm.BAD_DESC),
        ({"x_addr": 0x3002, "opcode": 0}, None),
        ({"a_addr": 0xF80}, qm.WINDOW_ERR),
        ({"rows": 64, "a_addr": 0x3800}, None),
        ({"rows": 64, "a_addr": 0x3820}, qm.WINDOW_ERR),
        ({"r_addr": 0x3FC0}, qm.WINDOW_ERR),
        ({"x_addr": 0x4000}, qm.WINDOW_ERR),
        ({"x_addr": 0x4000, "opcode": 0}, None),
    ):
        desc = qm.Descriptor(**{**good, **change})
        seen = qm.check_descriptor(desc, 0x1000, 0x4000)
        errors += expect(seen == status, f"descriptor {change}: {seen}, expected {status}")
        again = qm.Descriptor.from_bytes(qm.Descriptor(**{**good, **change}).to_bytes())
        errors += expect(again.words() == desc.words(), f"descriptor {change}: fields lost in bytes")
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=400)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    errors = check_rsqrt(rng) + check_cases() + check_random(rng, args.count)
    print("model check passed" if errors == 0 else f"model check failed: {errors} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
