import cocotb

import kc_model as km
import kc_stimulus as st
from kc_env import BEAT, MEM_BASE, Client, Env, run_batch
from kc_gls_checks import check_reset_known

SLVERR = 2


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_known(dut):
    env = Env(dut, 5)
    await check_reset_known(dut, env)
    env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_every_order_batch(dut):
    env = Env(dut, 21)
    await env.reset()
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 32)
    await client.configure()
    allocator = st.Allocator()
    descs = []
    for n in range(1, 17):
        frac = 2 * int(rng.integers(0, 8))
        descs.append(st.place(env, allocator, st.good_spd(rng, n, frac), frac, 0x100 + n))
    await run_batch(env, client, descs)
    orders = sorted(job.desc.order for job, seen in client.results
                    if km.decode_record(seen)["status"] == km.DONE)
    env.check(orders == list(range(1, 17)), f"orders done {orders}")
    env.check_memory("every order")
    env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_not_pd_last_column(dut):
    env = Env(dut, 61)
    await env.reset()
    rng = env.rng
    client = Client(env, 0, MEM_BASE, 8)
    await client.configure()
    allocator = st.Allocator()
    descs = [
        st.place(env, allocator, st.good_spd(rng, 7, 4), 4, 0x6000),
        st.place(env, allocator, st.fail_at(rng, 16, 15, 4), 4, 0x60FF),
        st.place(env, allocator, st.good_spd(rng, 12, 4), 4, 0x6001),
    ]
    await run_batch(env, client, descs)
    for job, seen in client.results:
        record = km.decode_record(seen)
        if job.desc.user_tag == 0x60FF:
            env.check(record["status"] == km.NOT_PD and record["fail_col"] == 15,
                      f"last column failure: record {record}")
        else:
            env.check(record["status"] == km.DONE, f"tag 0x{job.desc.user_tag:04x}: record {record}")
    env.check(len(client.results) == 3, f"{len(client.results)} records of 3")
    env.check_memory("not positive definite")
    env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_read_error_beat(dut):
    env = Env(dut, 102)
    await env.reset()
    rng = env.rng
    base, limit = st.window(0)
    client = Client(env, 0, base, 8, win_base=base, win_limit=limit)
    await client.configure()
    allocator = st.window_allocator(0)
    good = st.spd_jobs(env, rng, allocator, [6, 11], 0x2000)
    bad = st.spd_jobs(env, rng, allocator, [16], 0x2185)[0]
    rule = env.memory.fail_reads(bad.a_addr + 2 * BEAT, bad.a_addr + 3 * BEAT, SLVERR, False, count=None)
    env.forbid(bad.l_addr, bad.l_addr + km.l_bytes(16), "L of the read-error job")
    for desc, read_error in ((good[0], False), (bad, True), (good[1], False)):
        client.post(desc, read_error=read_error)
    await client.ring_doorbell()
    env.check(await client.collect(3000), "batch stalled")
    env.check(len(rule["hits"]) >= 1, "read error never injected")
    for job, seen in client.results:
        record = km.decode_record(seen)
        want = km.READ_ERR if job.desc.user_tag == 0x2185 else km.DONE
        env.check(record["status"] == want, f"tag 0x{job.desc.user_tag:04x}: record {record}")
    env.check(len(client.results) == 3, f"{len(client.results)} records of 3")
    env.check_memory("read error")
    env.finish()
