import time

from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import kc_model as km
from kc_env import value_of

KNOWN_CYCLES = 64
CONTROL_OUTPUTS = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready",
                   "m_axi_rready", "s_apb_pready", "irq")


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if value_of(getattr(dut, name)) is None]


async def check_reset_known(dut, env):
    """Control outputs known in reset, in every idle cycle after it and after the first register reads."""

    # in reset
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    unknown = unknown_outputs(dut)
    env.check(not unknown, f"in reset: unknown {unknown}")

    # every cycle after release
    await RisingEdge(dut.clk)
    dut.rst_ni.value = 1
    start = time.monotonic()
    for cycle in range(1, KNOWN_CYCLES + 1):
        await FallingEdge(dut.clk)
        unknown = unknown_outputs(dut)
        env.check(not unknown, f"cycle {cycle} after reset release: unknown {unknown}")
        if unknown:
            break
        env.check(value_of(dut.irq) == 0, f"cycle {cycle} after reset release: irq {value_of(dut.irq)}")
    seconds = time.monotonic() - start
    env.log.info(f"{KNOWN_CYCLES} idle cycles in {seconds:.1f} s, {KNOWN_CYCLES / seconds:.1f} cycles/s")
    env.model.reset()

    # first register accesses stay known
    await env.read_reg(km.REG_ID, label="after reset: ")
    await env.read_reg(km.REG_CONFIG, label="after reset: ")
    unknown = unknown_outputs(dut)
    env.check(not unknown, f"after register reads: unknown {unknown}")
