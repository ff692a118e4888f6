"""GPU reads of CPU memory while the CPU caches write the same lines."""

import cocotb

from env import Loopback, scale
from dv.model import defs

TIMEOUT_US = 2000


def line_address(line, offset=0):
    return (line << defs.LINE_SHIFT) + offset


def random_read(env, rng, lines):
    """One read of 16 to 128 bytes in one line: INCR or WRAP, aligned or not."""
    line = rng.choice(lines)
    shape = rng.randrange(7)
    if shape == 0:
        size, beats, offset = 4, 1, 16 * rng.randrange(8)
    elif shape == 1:
        size, beats = 6, rng.choice((1, 2))
        offset = 64 * rng.randrange(3 - beats)
    elif shape == 2:
        size = rng.choice((4, 5))
        beats = rng.randint(1, 128 >> size)
        offset = (rng.randrange((128 >> size) - beats + 1)) << size
    elif shape == 3:
        size = 4
        beats = rng.choice((2, 4, 8))
        offset = 16 * rng.randrange(8)
        return env.read(line_address(line, offset), beats, size, burst=defs.BURST_WRAP)
    elif shape == 4:
        size, beats = 5, rng.choice((2, 4))
        offset = 32 * rng.randrange(4)
        return env.read(line_address(line, offset), beats, size, burst=defs.BURST_WRAP)
    elif shape == 5:
        size, beats = 4, rng.randint(1, 7)
        offset = rng.randrange(16 * (8 - beats))
    else:
        size, beats, offset = 6, 1, rng.choice((0, 64)) + rng.randrange(64)
    return env.read(line_address(line, offset), beats, size)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def single_sector_reads(dut):
    """Sixteen-byte reads of lines that the CPU caches keep storing to."""
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(24)
    env.home.start_cpus(lines, operations=int(60 * scale()), store_lines=lines, think=40)
    for _ in range(int(300 * scale())):
        line = env.rng.choice(lines)
        env.read(line_address(line, 16 * env.rng.randrange(8)), 1, 4)
        if env.rng.random() < 0.3:
            await env.wait_cycles(env.rng.randint(1, 8))
    await env.drain()
    dut._log.info(env.summary())
    assert env.gpu.reads_done == env.gpu.read_count
    assert env.link.read_answers == env.link.read_requests
    env.finish("single_sector_reads")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def every_size_and_granule(dut):
    """Reads of every size, burst type and granule, plus rejected bursts, under CPU stores."""
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(32, base=0x100)
    env.home.start_cpus(lines, operations=int(80 * scale()), store_lines=lines[:16], think=40)
    for granule in (0, 1, 2, 3):
        await env.set_granule(granule)
        for _ in range(int(120 * scale())):
            random_read(env, env.rng, lines)
            if env.rng.random() < 0.3:
                await env.wait_cycles(env.rng.randint(1, 6))
        # rejected bursts: crossing a line, and FIXED
        line = env.rng.choice(lines)
        env.read(line_address(line, 96), 2, 5)
        env.read(line_address(line, 0), 2, 4, burst=defs.BURST_FIXED)
        await env.drain()
    dut._log.info(env.summary())
    assert env.gpu.rejected_reads >= 4, "too few rejected bursts reached the slave"
    assert env.gpu.slverr_reads == env.gpu.rejected_reads
    env.finish("every_size_and_granule")
