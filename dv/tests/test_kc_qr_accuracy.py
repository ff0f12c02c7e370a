import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from scipy.linalg import solve_triangular

import kc_qr_model as qm
from kc_env import BEAT
from kc_measure import Feeder, figure, steady_memory
from kc_qr_env import STALL_BUDGET, Task, conclude, returned_r, start_clients, start_env

SEED = 1401
COUNT = 1024
CLIENTS = 4
RING_SIZE = 24
CONDITION_MAX = 1000.0
LARGEST_BITS = (2.0, 15.0)
LSB_BOUND = 2.0
PASS_SHARE = 0.99
RECIPROCAL_ERROR = 2.0**-20


def conditioned_problem(rng, tries=400):
    """Random m x n problem whose quantized A has a condition number of at most CONDITION_MAX.

    Singular values are log-uniform between 1 and a target drawn log-uniformly
    up to CONDITION_MAX, and the largest element is log-uniform from 4 to
    32767. Rounding moves the spectrum, so the quantized A is measured again
    and drawn anew when it misses. b mixes a part in the range of A with a
    random residual part in a random ratio.
    """
    for _ in range(tries):
        n = int(rng.integers(1, qm.MAX_COLS + 1))
        m = int(rng.integers(n, qm.MAX_ROWS + 1))
        target = float(np.exp(rng.uniform(0.0, np.log(CONDITION_MAX))))
        largest = int(min(round(2 ** rng.uniform(*LARGEST_BITS)), 32767))
        left, _ = np.linalg.qr(rng.standard_normal((m, n)))
        right, _ = np.linalg.qr(rng.standard_normal((n, n)))
        sigma = np.exp(rng.uniform(0.0, np.log(target), n))
        sigma[0], sigma[-1] = 1.0, target
        a = (left * sigma) @ right.T
        a = np.round(a * largest / np.abs(a).max()).astype(np.int64)
        if np.linalg.matrix_rank(a) < n:
            continue
        condition = float(np.linalg.cond(a.astype(np.float64)))
        if condition > CONDITION_MAX:
            continue

        mix = rng.uniform(0.0, 1.0)
        image = a @ rng.standard_normal(n)
        noise = rng.standard_normal(m)
        b = mix * image / max(np.abs(image).max(), 1e-9) + (1 - mix) * noise / np.abs(noise).max()
        b = np.round(b * largest / np.abs(b).max()).astype(np.int64)
        return a, b, condition, largest
    raise RuntimeError("no conditioned problem found")


def float_qr(a, b):
    """float64 R with a positive diagonal, z = Q^T b with the same signs, and the residual norm."""
    q, r = np.linalg.qr(a.astype(np.float64))
    signs = np.where(np.diag(r) < 0, -1.0, 1.0)
    r *= signs[:, None]
    q *= signs
    z = q.T @ b.astype(np.float64)
    return r, z, float(np.linalg.norm(b - q @ z))


def lsb_errors(r_seen, z_seen, residual_seen, r_exp, reference):
    """Largest R error with its position, largest z error and residual error, in LSB of the returned R."""
    r_float, z_float, residual_float = reference
    scale = 2.0**-r_exp
    r_error = np.triu(np.abs(r_seen - r_float * scale))
    position = np.unravel_index(int(np.argmax(r_error)), r_error.shape)
    z_error = float(np.abs(z_seen - z_float * scale).max())
    residual_error = abs(residual_seen - residual_float * scale)
    return float(r_error[position]), tuple(int(p) for p in position), z_error, residual_error


def x_excess(r_seen, z_seen, x_seen, r_exp, x_exp, reference):
    """Distance of each returned x_i beyond its bound, positive where the bound is missed."""
    r_float, z_float, _ = reference
    n = r_float.shape[0]
    unit, x_unit = 2.0**r_exp, 2.0**x_exp
    half = unit / 2
    e_r = np.triu(np.abs(r_seen * unit - r_float) + half)
    e_z = np.abs(z_seen * unit - z_float) + half
    x_float = solve_triangular(r_float, z_float)
    inverse = np.abs(solve_triangular(r_float, np.eye(n)))
    bound = (inverse @ (e_z + e_r @ np.abs(x_float)) + RECIPROCAL_ERROR * np.abs(x_float)
             + x_unit * inverse @ np.abs(r_float) @ np.ones(n))
    return np.abs(x_seen * x_unit - x_float) - (bound + x_unit)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_qr_random_accuracy(dut):
    env = await start_env(dut, SEED)
    steady_memory(env)
    clients = await start_clients(env, CLIENTS, RING_SIZE)
    rng = env.rng
    problems = [conditioned_problem(rng) for _ in range(COUNT)]

    def source_of(client):
        tags = iter(range(client.index, COUNT, CLIENTS))
        return lambda: next((Task(*problems[tag][:2], 1, tag) for tag in tags), None)

    # distances from float64, read back before the space is reused
    results = {}
    x_checked = []
    x_misses = []

    def on_retire(_, job, seen):
        record = qm.decode_record(seen)
        tag = job.desc.user_tag
        a, b, condition, largest = problems[tag]
        label = f"tag {tag} {a.shape[0]} x {a.shape[1]} largest {largest} condition {condition:.0f}"
        if record["status"] != qm.DONE:
            env.log.info(f"miss: {label}: {qm.describe_record(record)}")
            results[tag] = None
            return
        r_seen, z_seen = returned_r(env, job)
        reference = float_qr(a, b)
        results[tag] = lsb_errors(r_seen, z_seen, record["residual"], record["r_exp"], reference)
        if record["sat"]:
            return
        x_seen = np.array(qm.unpack_rows(env.memory.read(job.desc.x_addr, BEAT), 1, a.shape[1])[0][0], dtype=float)
        excess = x_excess(r_seen, z_seen, x_seen, record["r_exp"], record["x_exp"], reference)
        x_checked.append(tag)
        if excess.max() > 0:
            worst = int(np.argmax(excess))
            x_misses.append(tag)
            env.log.info(f"miss: {label}: x[{worst}] = {int(x_seen[worst])} x 2^{record['x_exp']} beyond its bound "
                         f"by {excess[worst]:.3g}")

    feeder = Feeder(env, None, budget=STALL_BUDGET)
    feeder.on_retire = on_retire
    for client in clients:
        feeder.add(client, source_of(client))
    feeder.start(interval=16)
    while feeder.running and sum(feeder.posted.values()) < COUNT:
        await ClockCycles(dut.clk, 200)
    await feeder.drain()

    # every miss, then the figures
    env.check(len(results) == COUNT, f"{len(results)} of {COUNT} problems retired")
    misses = []
    for tag, errors in sorted(results.items()):
        if errors is None:
            misses.append(tag)
            continue
        r_error, (j, k), z_error, residual_error = errors
        if max(r_error, z_error, residual_error) > LSB_BOUND:
            misses.append(tag)
            a, _, condition, largest = problems[tag]
            env.log.info(f"miss: tag {tag} {a.shape[0]} x {a.shape[1]} largest {largest} condition {condition:.0f}: "
                         f"R[{j}][{k}] off by {r_error:.2f}, z by {z_error:.2f}, residual by {residual_error:.2f} LSB")
    done = [errors for errors in results.values() if errors is not None]
    share = 1 - len(misses) / max(len(results), 1)
    figure("QR problems with R, z and residual within 2 LSB of float64",
           f"{100 * share:.2f} % ({len(misses)} misses of {len(results)})", f">= {100 * PASS_SHARE:.0f} %")
    figure("QR largest R and z error", f"{max((max(e[0], e[2]) for e in done), default=0.0):.2f}", unit="LSB")
    figure("QR largest residual error", f"{max((e[3] for e in done), default=0.0):.2f}", unit="LSB")
    figure("QR x outside its bound", f"{len(x_misses)} of {len(x_checked)} problems with SAT clear", "0")
    conditions = np.array([problem[2] for problem in problems])
    largest = np.array([problem[3] for problem in problems])
    figure("QR condition numbers", f"median {np.median(conditions):.0f}, largest {conditions.max():.0f}, "
           f"{int(np.sum(conditions > 100))} above 100")
    figure("QR largest elements", f"{int(np.sum(largest < 10))} problems below 10, {int(np.sum(largest > 16384))} "
           f"above 16384")
    env.check(share >= PASS_SHARE, f"{len(misses)} of {len(results)} problems beyond {LSB_BOUND} LSB")
    env.check(not x_misses, f"x outside the bound of {len(x_misses)} problems, first tag {x_misses[:1]}")
    conclude(env, "accuracy")
