import cocotb
from cocotb.triggers import ClockCycles

import kc_model as km
import kc_stimulus as st
from kc_env import DOT_UNITS, MEM_BASE, Client, Env, stretched
from kc_measure import Probe, SlotPool, at_count, figure, steady_memory

BATCH = 64
ORDER = 16
RING_SIZE = 128
CYCLE_TARGET = 2000

# the target is that of the full block, a reduced build only prints its figures
TARGET = CYCLE_TARGET if DOT_UNITS == km.DOT_UNITS else None


@cocotb.test(timeout_time=stretched(200), timeout_unit="us")
async def test_batch_throughput(dut):
    env = Env(dut, 101)
    steady_memory(env)
    await env.reset()
    probe = Probe(env)
    client = Client(env, 0, MEM_BASE, RING_SIZE)
    await client.configure()
    pool = SlotPool()
    rng = env.rng

    # whole batch behind one doorbell
    for tag in range(BATCH):
        frac = 2 * int(rng.integers(0, 8))
        a = st.good_spd(rng, ORDER, frac)
        client.post(pool.place(env, a, frac, 0xA000 + tag))
    await client.ring_doorbell()
    await ClockCycles(dut.clk, 1)
    start = probe.last_tail_write(0)
    await client.collect(stretched(3000))
    env.check(len(client.results) == BATCH, f"{len(client.results)} of {BATCH} records retired")

    # from the doorbell to the last record's data beat
    last_record = client.ring.entry_address(BATCH - 1)
    end = probe.record_cycle(0, last_record, start)
    env.check(start is not None and end is not None, "doorbell or last record not seen on the bus")
    if start is not None and end is not None:
        cycles = end - start
        figure(at_count("batch cycles"), cycles, TARGET and f"<= {TARGET}", "cycles")
        for label, name in (("slot store read port", "rd"), ("scale lanes", "scale"),
                            ("square-root unit", "root"), ("dot-array issue", "issue"),
                            ("R channel", "r"), ("W channel", "w")):
            figure(at_count(f"{label} utilisation"), f"{100 * probe.utilisation(name, start, end + 1):.1f} %")
        figure(at_count("peak outstanding writes"), probe.peak_outstanding(start, end + 1))
        figure(at_count("dot-array issues per matrix"), f"{probe.count('issue', start, end + 1) / BATCH:.1f}")
        figure(at_count("slot store reads per matrix"), f"{probe.count('rd', start, end + 1) / BATCH:.1f}")
        data_writes = [address for awid, address, cycle in probe.aw_log
                       if awid == 0 and start <= cycle <= end]
        figure(at_count("data writes per matrix"), f"{len(data_writes) / BATCH:.1f} "
               f"({len(set(data_writes)) / BATCH:.1f} distinct beats)")
        starts = probe.starts[0].cycles
        issues = probe.series["issue"].cycles
        env.log.info(
            f"batch timeline from the doorbell: first slot start {starts[0] - start}, "
            f"last slot start {starts[-1] - start}, last issue {issues[-1] - start}, "
            f"last record {cycles} cycles"
        )
        if TARGET is not None:
            env.check(cycles <= TARGET, f"{BATCH} order-{ORDER} matrices took {cycles} cycles, target {TARGET}")

    env.check_memory("batch")
    await env.check_dot_units()
    env.finish()
