import numpy as np

import kc_qr_model as qm
import kc_soak as soak
from kc_env import BEAT
from kc_qr_env import Task, random_problem, window_of
from kc_soak import DECERR, SLVERR

GOOD = "good"
SHORT = "short"
SPECIAL = "special"
READ_FIRST = "read_first"
READ_SECOND = "read_second"
WRITE_R = "write_r"
WRITE_X = "write_x"
BAD_DESC = "bad_desc"
WINDOW_ERR = "window_err"

READ_FLAVORS = (READ_FIRST, READ_SECOND)
WRITE_FLAVORS = (WRITE_R, WRITE_X)

# every seed carries each of these at least once
REQUIRED_FLAVORS = [
    (SHORT, None), (SHORT, None), (SPECIAL, None),
    (READ_FIRST, SLVERR), (READ_FIRST, DECERR), (READ_SECOND, SLVERR), (READ_SECOND, DECERR),
    (WRITE_R, SLVERR), (WRITE_R, DECERR), (WRITE_X, SLVERR), (WRITE_X, DECERR),
    (BAD_DESC, None), (WINDOW_ERR, None),
]

# drawn for the other jobs
RANDOM_FLAVORS = [
    (GOOD, 60), (SHORT, 8), (SPECIAL, 10), (READ_FIRST, 3), (READ_SECOND, 3), (WRITE_R, 3), (WRITE_X, 3),
    (BAD_DESC, 5), (WINDOW_ERR, 5),
]


def plan_jobs(rng, clients, jobs_per_client):
    return soak.plan_jobs(rng, clients, jobs_per_client, RANDOM_FLAVORS, REQUIRED_FLAVORS,
                          READ_FLAVORS + WRITE_FLAVORS, insert=True)


def special_problem(rng, m, n):
    a, b = random_problem(rng, m, n)
    kind = int(rng.integers(0, 5))
    if kind == 0:
        a[rng.random(m) < 0.4] = 0
    elif kind == 1:
        a[:, rng.integers(0, n)] = 0
    elif kind == 2:
        a = np.where(rng.random((m, n)) < 0.5, -32768, 32767).astype(np.int64)
        b = np.where(rng.random(m) < 0.5, -32768, 32767).astype(np.int64)
    elif kind == 3:
        a, b = rng.integers(-9, 10, (m, n)), rng.integers(-9, 10, m)
    else:
        a[:] = 0
    return a, b


def shape_of(rng, flavor):
    if flavor == SHORT:
        n = int(rng.integers(2, qm.MAX_COLS + 1))
        return int(rng.integers(1, n)), n
    if flavor == READ_SECOND:
        return int(rng.integers(qm.ROWS_READ_ONCE + 1, qm.MAX_ROWS + 1)), int(rng.integers(1, qm.MAX_COLS + 1))
    return int(rng.integers(1, qm.MAX_ROWS + 1)), int(rng.integers(1, qm.MAX_COLS + 1))


def bad_changes(rng, m, n):
    kind = int(rng.integers(0, 7))
    if kind == 0:
        return {"opcode": int(rng.integers(2, 16))}
    if kind == 1:
        return {"rows": 0 if rng.integers(0, 2) else int(rng.integers(qm.MAX_ROWS + 1, 128))}
    if kind == 2:
        return {"cols": 0 if rng.integers(0, 2) else int(rng.integers(qm.MAX_COLS + 1, 16))}
    if kind == 3:
        return {"a_addr_offset": int(rng.integers(1, BEAT))}
    if kind == 4:
        return {"r_addr_offset": int(rng.integers(1, BEAT))}
    if kind == 5:
        return {"opcode": 1, "x_addr_offset": int(rng.integers(1, BEAT))}
    # bad ahead of a range outside the window
    return {"rows": qm.MAX_ROWS + 1, "a_addr": 0xFFFF_FFE0}


def window_changes(rng, client, m, n, opcode):
    base, limit = window_of(client)
    kind = int(rng.integers(0, 6 if opcode else 5))
    if kind == 0:
        # rows that run past the limit
        return {"a_addr": limit - BEAT * int(rng.integers(1, m)) if m > 1 else limit}
    if kind == 1:
        return {"r_addr": limit - BEAT * int(rng.integers(0, n))}
    if kind == 2:
        return {"a_addr": base - BEAT * int(rng.integers(1, m + 1))}
    if kind == 3:
        return {"r_addr": window_of((client + 1 + int(rng.integers(0, 3))) % 4)[0] + 0x2000}
    if kind == 4:
        return {"a_addr": 0xFFFF_FFE0}
    return {"x_addr": limit}


def make_task(rng, client, plan, tag, epsilon):
    """A task of the plan's flavor, an R write error where no problem for an x write error turns up."""
    flavor = plan.flavor
    m, n = shape_of(rng, flavor)
    opcode = int(rng.integers(0, 2))
    if flavor == SPECIAL:
        a, b = special_problem(rng, m, n)
    else:
        a, b = random_problem(rng, m, n)
    if flavor == WRITE_X:
        # x is written only for a problem that ends DONE
        opcode = 1
        for _ in range(20):
            if qm.solve_problem(a, b, 1, epsilon).solved:
                break
            m, n = shape_of(rng, GOOD)
            a, b = random_problem(rng, m, n)
        else:
            flavor = WRITE_R
    junk = qm.random_junk(rng) if rng.random() < 0.3 else None
    changes = {}
    if flavor == BAD_DESC:
        changes = bad_changes(rng, m, n)
    elif flavor == WINDOW_ERR:
        changes = window_changes(rng, client, m, n, opcode)
    task = Task(a, b, opcode, tag, changes=changes, junk=junk, read_error=flavor in READ_FLAVORS,
                write_error=flavor in WRITE_FLAVORS)
    task.flavor = flavor
    return task


def resolve_offsets(task):
    """Turn offsets of the bad-descriptor rules into addresses, once the rows are placed."""
    base = task.address
    m, n = task.rows, task.cols
    places = {"a_addr": base, "r_addr": base + BEAT * m, "x_addr": base + BEAT * (m + n)}
    for name in list(task.changes):
        if name.endswith("_offset"):
            field = name[: -len("_offset")]
            task.changes[field] = places[field] + task.changes.pop(name)


def arm_rules(rng, memory, task, response):
    """Memory rules of a read or write error, on the placed rows and outputs of the task."""
    base = task.address
    m, n = task.rows, task.cols
    if task.flavor == READ_FIRST:
        row = int(rng.integers(0, m))
        return [memory.fail_reads(base + BEAT * row, base + BEAT * (row + 1), response, bool(rng.integers(0, 2)),
                                  count=1)]
    if task.flavor == READ_SECOND:
        row = int(rng.integers(qm.ROWS_READ_ONCE, m))
        return [memory.fail_reads(base + BEAT * row, base + BEAT * (row + 1), response, bool(rng.integers(0, 2)),
                                  count=1, skip=1)]
    if task.flavor == WRITE_R:
        beat = base + BEAT * (m + int(rng.integers(0, n)))
    elif task.flavor == WRITE_X:
        beat = base + BEAT * (m + n)
    else:
        return []
    return [memory.fail_writes(beat, beat + BEAT, response, awid=0, count=1)]
