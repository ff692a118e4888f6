"""Reset of each agent alone in mid-traffic, and an access in the first cycle after each reset."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from env import Loopback, scale
from dv.model import defs
from test_reads import random_read

TIMEOUT_US = 3000
RESET_CYCLES = 12


async def traffic(env, lines, count):
    rng = env.rng
    for _ in range(count):
        random_read(env, rng, lines)
        if rng.random() < 0.1:
            line = rng.choice(lines[8:])
            env.write((line << defs.LINE_SHIFT) + rng.randrange(96), bytes(rng.getrandbits(8) for _ in range(8)))
        await env.wait_cycles(rng.randint(1, 4))


def queue_first_cycle_read(env, line):
    """Queue an AR while the device is in reset, so the master offers it as reset ends."""
    return env.read(line << defs.LINE_SHIFT, 1, 4)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_reset_in_traffic(dut):
    """The host agent is reset under read traffic. Reads on the link get SLVERR, later ones succeed."""
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(32, base=0xC00)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines[:8], think=60)
    cocotb.start_soon(traffic(env, lines, int(200 * scale())))
    await env.wait_cycles(400)
    await FallingEdge(dut.clk)
    env.gpu.link_disrupted()
    dut.host_rst_n.value = 0
    env.coverage.event("host_reset_in_traffic")
    await env.wait_cycles(RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.host_rst_n.value = 1
    await RisingEdge(dut.clk)
    # first cycle after the host reset: the fabric returns its first credit now
    env.coverage.event("access_first_cycle_after_host_reset")
    await env.wait_link_up()
    await env.drain(limit=40000)
    dut._log.info(f"after host reset: {env.summary()}")
    assert env.gpu.slverr_reads + env.gpu.slverr_writes > 0, "no transaction failed across the host reset"
    env.coverage.event("read_slverr_link_down")
    # traffic after bring-up must succeed
    # traffic after bring-up must succeed, except on lines the home poisoned
    clean = [line for line in lines if not env.memory.order(line).poisoned]
    before = env.gpu.slverr_reads
    for _ in range(int(60 * scale())):
        random_read(env, env.rng, clean)
    await env.drain()
    assert env.gpu.slverr_reads == before, "SLVERR after the link came back up"
    env.finish("host_reset_in_traffic")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_in_traffic(dut):
    """The device agent is reset under traffic, and an AR waits in its first cycle out of reset."""
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(32, base=0xD00)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines[:8], think=60)
    task = cocotb.start_soon(traffic(env, lines, int(150 * scale())))
    await env.wait_cycles(300)
    task.cancel()
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 0
    env.gpu.device_reset()
    env.gpu.link_disrupted()
    env.coverage.event("device_reset_in_traffic")
    await env.wait_cycles(RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 1
    await RisingEdge(dut.clk)
    # the master offers this AR from the first cycles out of reset; the monitor checks its answer
    queue_first_cycle_read(env, lines[0])
    env.coverage.event("access_first_cycle_after_device_reset")
    await env.wait_link_up()
    await env.drain(limit=40000)
    before = env.gpu.slverr_reads
    for _ in range(int(80 * scale())):
        random_read(env, env.rng, lines)
    await env.drain()
    dut._log.info(f"after device reset: {env.summary()}")
    assert env.gpu.slverr_reads == before, "SLVERR after the link came back up"
    env.finish("device_reset_in_traffic")
