import cocotb
import numpy as np

import kc_qr_model as qm
from kc_qr_env import QrClient, Task, conclude, records, run_together, start_env


def tie_problems(epsilon):
    """Problems whose diagonal meets epsilon << shift exactly, and one just above it, with the failing column."""
    problems = [
        ("tie at column 0", [[epsilon]], [1], 0),
        ("negative tie at column 0", [[-epsilon]], [-3], 0),
        ("tie at column 1", [[3 * epsilon // 2 + 1, -5], [0, epsilon], [0, 0]], [2, 7, 0], 1),
        ("above the tie", [[epsilon + 1]], [1], None),
    ]
    for name, a, b, column in problems:
        a = np.asarray(a, dtype=np.int64)
        if a.min() >= -32768 and a.max() <= 32767:
            yield name, a, np.asarray(b, dtype=np.int64), column


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_qr_rank_threshold_tie(dut):
    env = await start_env(dut, 181)

    # a diagonal loaded from one row is exact, so epsilon equal to |a| meets the threshold at every shift
    epsilons = (1, 300, 4097, 32768)
    clients = [QrClient(env, index, 16, epsilon=epsilon) for index, epsilon in enumerate(epsilons)]
    for client in clients:
        await client.configure()
    env.restrict_traffic()

    batches = []
    expected = {}
    for client in clients:
        tasks = []
        for name, a, b, built_for in tie_problems(client.epsilon):
            for opcode in (0, 1):
                tag = 0x7800 + 0x100 * client.index + len(tasks)
                problem = qm.solve_problem(a, b, opcode, client.epsilon)
                expected[tag] = (name, problem.status, problem.fail_col)
                tasks.append(Task(a, b, opcode, tag))

                # stimulus sanity: the model calls every tie rank-deficient at the column it was built for
                env.check((problem.status, problem.fail_col) == ((qm.DONE, 0) if built_for is None else
                                                                  (qm.RANK_DEF, built_for)),
                          f"model: epsilon {client.epsilon}, {name} ends {qm.STATUS_NAMES[problem.status]} "
                          f"at column {problem.fail_col}")
        batches.append((client, tasks))

    await run_together(env, batches)
    for client, tasks in batches:
        env.check(len(client.results) == len(tasks), f"client {client.index}: {len(client.results)} records")
        for job, record in records(client):
            name, status, column = expected[job.desc.user_tag]
            env.check(record["status"] == status and (status != qm.RANK_DEF or record["fail_col"] == column),
                      f"epsilon {client.epsilon}, {name}: {qm.describe_record(record)}, model says "
                      f"{qm.STATUS_NAMES[status]} at column {column}")
    conclude(env, "rank threshold tie")
