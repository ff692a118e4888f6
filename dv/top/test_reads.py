"""GPU reads of CPU memory while the CPU caches write the same lines."""

import cocotb

from env import Loopback, scale
from dv.model import defs

TIMEOUT_US = 2000


def line_address(line, offset=0):
    return (line << defs.LINE_SHIFT) + offset


def random_read(env, rng, lines, arid=None):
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
        return env.read(line_address(line, offset), beats, size, burst=defs.BURST_WRAP, arid=arid)
    elif shape == 4:
        size, beats = 5, rng.choice((2, 4))
        offset = 32 * rng.randrange(4)
        return env.read(line_address(line, offset), beats, size, burst=defs.BURST_WRAP, arid=arid)
    elif shape == 5:
        size, beats = 4, rng.randint(1, 7)
        offset = rng.randrange(16 * (8 - beats))
    else:
        size, beats, offset = 6, 1, rng.choice((0, 64)) + rng.randrange(64)
    return env.read(line_address(line, offset), beats, size, arid=arid)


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
    env.check_link_quiet()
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
    env.check_link_quiet()
    env.finish("every_size_and_granule")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reads_on_one_id(dut):
    """Reads on four AXI IDs, mixing client hits with misses behind CPU stores: R in AR order per ID."""
    env = Loopback(dut, ddr_latency=60)
    await env.start()
    hits = env.cpu_lines(16, base=0x180)
    misses = env.cpu_lines(24, base=0x1C0)
    for line in hits:
        env.read(line_address(line), 2, 6)
    await env.drain()
    env.home.start_cpus(misses, operations=int(120 * scale()), store_lines=misses, think=12)
    rng = env.rng
    ids = [env.new_id() for _ in range(4)]
    for _ in range(int(240 * scale())):
        lines = hits if rng.random() < 0.5 else misses
        random_read(env, rng, lines, arid=rng.choice(ids))
        if rng.random() < 0.2:
            await env.wait_cycles(rng.randint(1, 8))
    await env.drain()
    dut._log.info(env.summary())
    assert env.gpu.reads_done == env.gpu.read_count
    env.check_link_quiet()
    env.finish("reads_on_one_id")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def snoop_against_read_miss(dut):
    """Snoops of lines the client holds in part, sent while its miss of the line waits at the home."""
    env = Loopback(dut, ddr_latency=30)
    await env.start()
    lines = env.cpu_lines(8, base=0x200)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines, think=20)
    env.snoop_before_client(0.8)
    rng = env.rng
    # single sectors leave the client with part of a line, so it misses on lines it holds
    for _ in range(int(300 * scale())):
        if rng.random() < 0.8:
            env.read(line_address(rng.choice(lines), 16 * rng.randrange(8)), 1, 4)
        else:
            random_read(env, rng, lines)
        await env.wait_cycles(rng.randint(1, 4))
    await env.drain()
    dut._log.info(env.summary())
    assert env.home.stats["snoops_with_client_request_queued"] >= 8, "too few snoops met a client miss"
    env.check_link_quiet()
    env.finish("snoop_against_read_miss")
