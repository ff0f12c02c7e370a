import cocotb

import kc_qr_model as qm
from kc_env import BEAT
from kc_qr_env import STALL_BUDGET, QrEnv, Task, conclude, random_problem, records, run_batch, setup
from kc_gls_checks import check_reset_known

SLVERR = 2
ERROR_TAG = 0x24E0
ERROR_AFTER_COLS = 4


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_qr_reset_known(dut):
    env = QrEnv(dut, 5)
    await check_reset_known(dut, env)
    env.finish()


def sweep_rows(n):
    """Fewer rows than columns, a square problem, and rows past the sixteenth, which are read twice."""
    return sorted({max(n - 1, 1), n, qm.ROWS_READ_ONCE + n})


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_qr_sweep_read_error(dut):
    env, rng, (client,) = await setup(dut, 2401, 1, 24)

    # every task is placed now, so the failing rows have their addresses before the batch starts
    tasks = []
    for n in range(1, qm.MAX_COLS + 1):
        for index, m in enumerate(sweep_rows(n)):
            for opcode in (0, 1):
                a, b = random_problem(rng, m, n)
                tasks.append(Task(a, b, opcode, tag=0x2400 + 0x10 * n + 2 * index + opcode))
        if n == ERROR_AFTER_COLS:
            a, b = random_problem(rng, 20, 6)
            failing = Task(a, b, 1, tag=ERROR_TAG, read_error=True)
            tasks.append(failing)
    for task in tasks:
        client.pin(task)

    # the eleventh row fails on its only read, so the scan stops with rows still in flight
    row = 10
    rule = env.memory.fail_reads(failing.address + BEAT * row, failing.address + BEAT * (row + 1), SLVERR, False)

    await run_batch(env, client, tasks, STALL_BUDGET)
    env.check(len(rule["hits"]) == 1, f"read error injected {len(rule['hits'])} times")
    env.check(len(client.results) == len(tasks), f"{len(client.results)} records for {len(tasks)} jobs")

    # stimulus sanity: the model agrees with the statuses the sweep was built for
    after = False
    followers = 0
    for job, record in records(client):
        if job.desc.user_tag == ERROR_TAG:
            env.check(job.status == qm.READ_ERR and record["status"] == qm.READ_ERR,
                      f"read error job: model {qm.STATUS_NAMES[job.status]}, {qm.describe_record(record)}")
            after = True
            continue
        followers += after
        if job.desc.rows < job.desc.cols:
            env.check(record["status"] == qm.RANK_DEF, f"{job.desc.rows}x{job.desc.cols}: {qm.describe_record(record)}")
    expected = len(tasks) - tasks.index(failing) - 1
    env.check(followers == expected, f"{followers} jobs retired after the read error, expected {expected}")
    env.log.info(f"{len(tasks)} jobs, {followers} after the read error")
    conclude(env, "sweep with a read error")
