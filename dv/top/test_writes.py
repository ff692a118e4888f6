"""GPU writes of CPU memory through the client cache, and reads after writes."""

import cocotb

from env import Loopback, scale
from dv.model import defs

TIMEOUT_US = 2000


def line_address(line, offset=0):
    return (line << defs.LINE_SHIFT) + offset


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def masked_writes_and_reads(dut):
    """Partial and whole-sector writes, each followed by a read on the same ID and line.

    The CPU caches load the written lines, which snoops the client cache, and
    store only to lines of their own, so every line has one writer side.
    """
    env = Loopback(dut)
    await env.start()
    gpu_lines = env.cpu_lines(24, base=0x400)
    cpu_lines = env.cpu_lines(8, base=0x480)
    env.home.start_cpus(gpu_lines + cpu_lines, operations=int(80 * scale()), store_lines=cpu_lines, think=40)
    rng = env.rng
    for _ in range(int(150 * scale())):
        line = rng.choice(gpu_lines)
        ident = env.new_id()
        if rng.random() < 0.4:
            env.read(line_address(line, 16 * rng.randrange(8)), 1, 4, arid=ident)
        offset = rng.randrange(128)
        length = rng.randint(1, min(128 - offset, 40))
        env.write(line_address(line, offset), bytes(rng.getrandbits(8) for _ in range(length)), size=6, arid=ident)
        env.read(line_address(line, 16 * (offset // 16)), 1, 4, arid=ident)
        if rng.random() < 0.2:
            env.read(line_address(rng.choice(cpu_lines), 0), 2, 6)
        if rng.random() < 0.5:
            await env.wait_cycles(rng.randint(1, 10))
    await env.drain()
    dut._log.info(env.summary())
    assert env.gpu.writes_done == env.gpu.write_count
    env.finish("masked_writes_and_reads")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def write_between_reads(dut):
    """Read, write, read of one line: the second read must see the write (write epoch)."""
    env = Loopback(dut)
    await env.start()
    await env.set_granule(3)
    lines = env.cpu_lines(16, base=0x500)
    rng = env.rng
    for _ in range(int(120 * scale())):
        line = rng.choice(lines)
        env.read(line_address(line, 0), 2, 6)
        sector = rng.randrange(8)
        env.write(line_address(line, 16 * sector + rng.randrange(8)), bytes(rng.getrandbits(8) for _ in range(4)))
        env.read(line_address(line, 16 * sector), 1, 4)
        if rng.random() < 0.3:
            await env.wait_cycles(rng.randint(1, 20))
    await env.drain()
    dut._log.info(env.summary())
    env.finish("write_between_reads")
