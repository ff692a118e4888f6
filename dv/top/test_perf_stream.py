"""Target (a): full-line read streaming keeps the device-bound link busy at a 320-cycle round trip."""

import cocotb
from cocotb.triggers import RisingEdge

from env import Loopback, scale
from dv.model import defs

TIMEOUT_US = 3000
ROUND_TRIP = 320
TARGET_BUSY = 0.90
PHY_MAX_DELAY = 24
# DAT entries the sender must still hold at the largest PHY delay (interface
# specification, Channels and credits)
DAT_CREDIT_MARGIN = 128
CREDIT_W = 16


async def measure_round_trip(env, line):
    """Cycles from the request flit leaving the device to the first answer flit reaching it."""
    dut = env.dut
    dut.rtt_arm.value = 1
    env.read(line << defs.LINE_SHIFT, 2, 6)
    await env.drain(limit=4000)
    await env.wait_cycles(2)
    assert int(dut.rtt_done.value), "round trip not measured"
    cycles = int(dut.rtt_cycles.value)
    dut.rtt_arm.value = 0
    await env.wait_cycles(2)
    return cycles


async def start_at_round_trip(dut, base, delay=PHY_MAX_DELAY):
    """Both PHY delays at `delay` cycles and the DDR latency set so that the measured round trip is 320."""
    env = Loopback(dut, link_monitor=False, backpressure=0, ddr_latency=1, to_host_delay=delay,
                   to_device_delay=delay, fabric_hold=0.0)
    env.home.extra_sector_rate = 0.0
    await env.start()
    await env.set_granule(3)
    # the first read after reset can meet the client cache still clearing its tags
    await measure_round_trip(env, base + 2)
    unloaded = await measure_round_trip(env, base)
    env.home.ddr_latency = 1 + ROUND_TRIP - unloaded
    measured = await measure_round_trip(env, base + 1)
    dut._log.info(f"round trip with DDR latency 1: {unloaded} cycles; DDR latency set to {env.home.ddr_latency}")
    print(f"FIGURE round_trip_cycles {measured} target {ROUND_TRIP}", flush=True)
    assert abs(measured - ROUND_TRIP) <= 2, f"round trip {measured} cycles, not {ROUND_TRIP}"
    return env


class DatCredits:
    """Lowest DAT credit count of the host's link transmitter while enabled."""

    def __init__(self, dut):
        self.dut = dut
        self.counts = dut.u_host.u_link_port.u_packer.credit_count
        self.enabled = False
        self.lowest = None

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.enabled:
                value = (int(self.counts.value) >> (defs.CH_DAT * CREDIT_W)) & ((1 << CREDIT_W) - 1)
                if self.lowest is None or value < self.lowest:
                    self.lowest = value


async def stream_full_lines(dut, delay):
    """Full-line reads of distinct lines at a 320-cycle round trip; returns the busy share and the lowest DAT credits."""
    base = 0x40000
    env = await start_at_round_trip(dut, base, delay)
    credits = DatCredits(dut)
    cocotb.start_soon(credits.run())

    count = int(1600 * scale())
    lines = [base + 16 + i for i in range(count)]
    for line in lines:
        env.read(line << defs.LINE_SHIFT, 2, 6)
    while env.gpu.reads_done < 2 + 250:
        await env.wait_cycles(8)
    dut.meter_enable.value = 1
    credits.enabled = True
    while env.gpu.reads_done < 2 + count - 250:
        await env.wait_cycles(8)
    dut.meter_enable.value = 0
    credits.enabled = False
    await env.drain(limit=40000)
    cycles = int(dut.to_device_cycles.value)
    busy = int(dut.to_device_busy_flits.value) / max(cycles, 1)
    dut._log.info(f"PHY delays {delay}: {cycles} cycles measured, {int(dut.to_device_busy_flits.value)} busy flits, "
                  f"{int(dut.to_device_data_slots.value)} data slots, DAT credits down to {credits.lowest}; "
                  f"{env.summary()}")
    return busy, credits.lowest


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def full_line_stream(dut):
    """Both PHY delays at 24 cycles; the DDR latency is set so that the measured round trip is 320.

    The host's DAT credits must also stay at or above the margin the
    specification gives for the credit loop at this delay.
    """
    busy, lowest = await stream_full_lines(dut, PHY_MAX_DELAY)
    print(f"FIGURE device_bound_link_busy {busy:.3f} target {TARGET_BUSY:.2f}", flush=True)
    print(f"FIGURE dat_credits_lowest {lowest} target {DAT_CREDIT_MARGIN}", flush=True)
    assert busy >= TARGET_BUSY, f"device-bound link busy {busy:.3f}, target {TARGET_BUSY}"
    assert lowest is not None and lowest >= DAT_CREDIT_MARGIN, \
        f"DAT credits fell to {lowest} at PHY delays of {PHY_MAX_DELAY}, margin {DAT_CREDIT_MARGIN}"
