#!/usr/bin/env python3
import argparse
import math
import sys

import numpy as np

import kc_model as km


def check_rsqrt():
    errors = 0
    worst_rcp = worst_sq = 0.0
    for m in range(1 << 14, 1 << 16):
        rcp, sq = km.rsqrt_mantissa(m)
        x = m / 2.0**16
        exact_rcp = 2.0**17 / math.sqrt(x)
        exact_sq = 2.0**18 * math.sqrt(x)
        worst_rcp = max(worst_rcp, abs(rcp - exact_rcp))
        worst_sq = max(worst_sq, abs(sq - exact_sq))
        if abs(rcp - exact_rcp) > 1.0 or abs(sq - exact_sq) > 1.0:
            errors += 1
            if errors <= 5:
                print(f"rsqrt m={m}: rcp {rcp} vs {exact_rcp:.3f}, sq {sq} vs {exact_sq:.3f}")
    print(f"rsqrt: worst rcp error {worst_rcp:.3f} ulp, worst sq error {worst_sq:.3f} ulp")
    return errors


def check_normalize(rng):
    errors = 0
    samples = [1, 2, 3, 2**16 - 1, 2**16, 2**47 - 1, 65535 << 2, 131071]
    samples += [int(v) for v in rng.integers(1, 2**47, 2000)]
    samples += [int(v) for v in rng.integers(1, 2**20, 2000)]
    for d in samples:
        m, h = km.normalize(d)
        if not (1 << 14) <= m < (1 << 16):
            errors += 1
            print(f"normalize d={d}: m={m} out of range")
            continue
        if abs(m * 2.0 ** (2 * h) - d) > 2.0 ** (2 * h - 1) + 1e-9:
            errors += 1
            print(f"normalize d={d}: m={m} h={h} off")
    print(f"normalize: {len(samples)} pivots")
    return errors


def check_factor(rng, count, tolerance):
    errors = 0
    worst_l = worst_r = 0.0
    factored = 0
    while factored < count:
        n = int(rng.integers(1, 17))
        frac = 2 * int(rng.integers(0, 8))
        a = km.random_spd(rng, n, spread=rng.uniform(0.3, 1.0))
        if not km.clearly_spd(a):
            continue
        result = km.factor(a, n, frac, 0)
        if result.status != km.DONE:
            print(f"order {n}: model says NOT_PD at {result.fail_col} on an SPD matrix")
            errors += 1
            continue
        factored += 1
        exact = np.linalg.cholesky(a / 2.0**frac)
        scaled = exact * 2.0**result.lfrac
        difference = np.max(np.abs(result.l_out - np.tril(scaled)))
        worst_l = max(worst_l, difference)
        if difference > tolerance or result.sat:
            errors += 1
            print(f"order {n} f={frac}: L off by {difference:.2f} lsb, sat={result.sat}")
        for j in range(n):
            value = result.rcp[j] * 2.0 ** result.exponent[j]
            relative = abs(value * exact[j][j] - 1.0)
            worst_r = max(worst_r, relative)
            if relative > 2.0**-15:
                errors += 1
                print(f"order {n} f={frac}: reciprocal {j} off by {relative:.2e}")
    print(f"factor: {factored} matrices, worst L error {worst_l:.2f} lsb, "
          f"worst reciprocal error {worst_r:.2e}")
    return errors


def check_not_pd(rng, count):
    errors = 0
    for _ in range(count):
        n = int(rng.integers(2, 17))
        a = km.random_spd(rng, n)
        column = int(rng.integers(0, n))
        a[column][column] = -int(rng.integers(0, 100))
        result = km.factor(a, n, 0, 0)
        if result.status != km.NOT_PD or result.fail_col > column:
            errors += 1
            print(f"order {n}: negative diagonal at {column}, model gives "
                  f"{km.STATUS_NAMES[result.status]} at {result.fail_col}")
    print(f"not_pd: {count} matrices")
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=400)
    parser.add_argument("--tolerance", type=float, default=3.0)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    errors = check_rsqrt()
    errors += check_normalize(rng)
    errors += check_factor(rng, args.count, args.tolerance)
    errors += check_not_pd(rng, 100)
    print("model check " + ("passed" if errors == 0 else f"failed with {errors} errors"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
