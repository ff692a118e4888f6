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


def fresh_bytes(env, line, offset, length):
    """Bytes that differ from the newest value the model has for them, so a stale read shows."""
    entry = env.memory.order(line)
    image = bytearray(entry.versions[-1])
    for pending in entry.pending:
        for position, value in (pending.written or {}).items():
            image[position] = value
    return bytes(image[offset + i] ^ env.rng.randint(1, 255) for i in range(length))


async def write_accepted(env, *args, limit=2000, **kwargs):
    """Issue a write and wait for its AW handshake, so a read issued next is accepted after it.

    The write is assumed to be the only one waiting for its AW.
    """
    target = env.gpu.write_count + 1
    env.write(*args, **kwargs)
    for _ in range(limit):
        if env.gpu.write_count >= target:
            return
        await env.wait_cycles(1)
    raise AssertionError(f"AW not accepted in {limit} cycles")


def assert_lines_checked(env, lines):
    uncertain = [hex(line) for line in lines if env.memory.order(line).uncertain]
    assert not uncertain, f"lines left out of the read check: {uncertain}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def read_write_read_one_id(dut):
    """A full-line read still waiting on memory, then a write and a sector read, all on one AXI ID.

    The second read falls inside the first read's request, so it must not join
    that MSHR, and it must return the new bytes.
    """
    env = Loopback(dut, ddr_latency=80)
    await env.start()
    await env.set_granule(3)
    rng = env.rng
    fresh = env.cpu_lines(int(100 * scale()), base=0x600)
    seen = env.cpu_lines(8, base=0x6C0)
    env.home.start_cpus(fresh + seen, operations=int(40 * scale()), think=40)
    ids = [env.new_id() for _ in range(2)]
    for line in fresh:
        if rng.random() < 0.25:
            line = rng.choice(seen)
        ident = rng.choice(ids)
        env.read(line_address(line), 2, 6, arid=ident)
        offset = rng.randrange(128)
        length = rng.randint(1, min(128 - offset, 20))
        await write_accepted(env, line_address(line, offset), fresh_bytes(env, line, offset, length), arid=ident)
        env.read(line_address(line, 16 * (offset // 16)), 1, 4, arid=ident)
        if rng.random() < 0.3:
            env.read(line_address(line, 16 * (offset // 16)), 1, 4, arid=ids[0] ^ ids[1] ^ ident)
        await env.wait_cycles(rng.randint(1, 12))
    await env.drain()
    dut._log.info(env.summary())
    assert env.gpu.writes_done == env.gpu.write_count
    assert_lines_checked(env, fresh + seen)
    env.check_link_quiet()
    env.finish("read_write_read_one_id")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def writes_and_cpu_stores_same_lines(dut):
    """GPU masked writes and reads share lines with CPU stores and loads.

    A CPU store to a line with a GPU write open waits for its B, so every
    store keeps one place in the line's order. RdUnique fills then carry the
    CPUs' dirty sectors, and snoops meet the client's write misses.
    """
    env = Loopback(dut, ddr_latency=30)
    await env.start()
    rng = env.rng
    lines = env.cpu_lines(24, base=0x700)
    env.home.start_cpus(lines, operations=int(80 * scale()), store_lines=lines, think=20, skip_gpu_writes=True)
    env.snoop_before_client(0.3, cpu_ops=(defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE))
    for _ in range(int(200 * scale())):
        line = rng.choice(lines)
        offset = rng.randrange(128)
        length = rng.randint(1, min(128 - offset, 48))
        ident = env.new_id()
        env.write(line_address(line, offset), fresh_bytes(env, line, offset, length), arid=ident)
        if rng.random() < 0.5:
            env.read(line_address(line, 16 * (offset // 16)), 1, 4, arid=ident)
        if rng.random() < 0.3:
            env.read(line_address(rng.choice(lines)), 2, 6)
        await env.wait_cycles(rng.randint(1, 16))
    await env.drain()
    dut._log.info(f"{env.summary()}, stores held for GPU writes {sum(c.stores_held for c in env.home.cpus)}")
    assert env.gpu.writes_done == env.gpu.write_count
    assert sum(c.stores for c in env.home.cpus) > 0, "no CPU store ran"
    assert_lines_checked(env, lines)
    env.check_link_quiet()
    env.finish("writes_and_cpu_stores_same_lines")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def snoop_against_writeback(dut):
    """Writes to twelve lines of one client set evict dirty lines while CPUs load and store them.

    The lines are 4,096 lines apart, so they share a set for any set count up
    to 4,096. Half the WriteBacks get a CPU request queued just ahead of them.
    A snoop that finds its line in the writeback buffer is answered from
    there, and after a SnpInvalid the home drops the WriteBack that follows.
    """
    env = Loopback(dut, ddr_latency=40)
    await env.start()
    rng = env.rng
    lines = [env.cpu_lines(1, base=0x800 + 4096 * i)[0] for i in range(12)]
    env.home.start_cpus(lines, operations=int(80 * scale()), store_lines=lines, think=10, skip_gpu_writes=True)
    env.snoop_before_client(0.5, ops=(defs.FAB_WRITE_BACK,), cpu_ops=(defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE))
    for _ in range(int(160 * scale())):
        line = rng.choice(lines)
        offset = rng.randrange(128)
        length = rng.randint(1, min(128 - offset, 32))
        env.write(line_address(line, offset), fresh_bytes(env, line, offset, length))
        if rng.random() < 0.3:
            env.read(line_address(rng.choice(lines), 16 * rng.randrange(8)), 1, 4)
        await env.wait_cycles(rng.randint(2, 12))
    await env.drain()
    stats = env.home.stats
    dut._log.info(f"{env.summary()}, stores held for GPU writes {sum(c.stores_held for c in env.home.cpus)}")
    assert env.gpu.writes_done == env.gpu.write_count
    assert stats["writebacks"] + stats["writebacks_stale"] > 0, "no dirty line left the client"
    assert stats["writebacks_stale"] > 0, "no snoop met a line in the writeback buffer"
    assert_lines_checked(env, lines)
    env.check_link_quiet()
    env.finish("snoop_against_writeback")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def writes_on_one_id(dut):
    """Writes on two AXI IDs to lines the client owns and to lines a CPU holds dirty: B in AW order per ID."""
    env = Loopback(dut, ddr_latency=60)
    await env.start()
    rng = env.rng
    owned = env.cpu_lines(8, base=0x900)
    remote = env.cpu_lines(16, base=0x940)
    for line in owned:
        env.write(line_address(line), fresh_bytes(env, line, 0, 16))
    await env.drain()
    env.home.start_cpus(remote, operations=int(100 * scale()), store_lines=remote, think=10, skip_gpu_writes=True)
    ids = [env.new_id() for _ in range(2)]
    for _ in range(int(160 * scale())):
        line = rng.choice(owned if rng.random() < 0.5 else remote)
        offset = rng.randrange(128)
        length = rng.randint(1, min(128 - offset, 64))
        env.write(line_address(line, offset), fresh_bytes(env, line, offset, length), arid=rng.choice(ids))
        if rng.random() < 0.2:
            env.read(line_address(line), 2, 6, arid=rng.choice(ids))
        await env.wait_cycles(rng.randint(0, 4))
    await env.drain()
    dut._log.info(env.summary())
    assert env.gpu.writes_done == env.gpu.write_count
    assert_lines_checked(env, owned + remote)
    env.check_link_quiet()
    env.finish("writes_on_one_id")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def narrow_writes(dut):
    """Writes with beats of 1 to 8 bytes (up to 128 one-byte beats), each read back on the same ID."""
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(12, base=0xA00)
    env.home.start_cpus(lines, operations=int(40 * scale()), think=40)
    rng = env.rng
    for _ in range(int(80 * scale())):
        line = rng.choice(lines)
        size = rng.randrange(4)
        offset = rng.randrange(128)
        length = rng.randint(1, 128 - offset)
        ident = env.new_id()
        env.write(line_address(line, offset), fresh_bytes(env, line, offset, length), size=size, arid=ident)
        env.read(line_address(line, 16 * (offset // 16)), 1, 4, arid=ident)
        if rng.random() < 0.3:
            await env.wait_cycles(rng.randint(1, 20))
    await env.drain()
    dut._log.info(env.summary())
    assert env.gpu.writes_done == env.gpu.write_count
    assert env.gpu.slverr_writes == 0, "a narrow write inside one line was rejected"
    assert_lines_checked(env, lines)
    env.check_link_quiet()
    env.finish("narrow_writes")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def write_epoch_on_the_link(dut):
    """A read after a write's AW sends its ReadSectors only after that write's WriteDone, under a new tag.

    A full-line read is sent first and left waiting on DDR (latency 300), then
    a partial write and a sector read of the same line follow. Without the
    epoch the sector read would join the waiting read.
    """
    env = Loopback(dut, ddr_latency=300)
    await env.start()
    lines = env.cpu_lines(6, base=0xA80)
    reads, writes, dones = [], {}, []
    take_to_host, take_to_device = env.link.to_host, env.link.to_device

    def to_host(cycle, packet):
        header = packet.header
        if header.opcode == defs.OP_READ_SECTORS:
            reads.append((cycle, header.tag, header.line, header.mask))
        elif header.opcode == defs.OP_WRITE_SECTORS:
            writes[header.tag] = header.line
        take_to_host(cycle, packet)

    def to_device(cycle, packet):
        header = packet.header
        if header.opcode == defs.OP_WRITE_DONE:
            dones.append((cycle, writes[header.tag]))
        take_to_device(cycle, packet)

    env.link.to_host, env.link.to_device = to_host, to_device
    rng = env.rng
    for line in lines:
        env.read(line_address(line), 2, 6)
        await env.wait_cycles(40)
        sector = rng.randrange(8)
        await write_accepted(env, line_address(line, 16 * sector + 4), fresh_bytes(env, line, 16 * sector + 4, 8))
        env.read(line_address(line, 16 * sector), 1, 4)
        await env.wait_cycles(rng.randint(1, 40))
    await env.drain()
    for line in lines:
        line_reads = [(cycle, tag, mask) for cycle, tag, request_line, mask in reads if request_line == line]
        done = [cycle for cycle, done_line in dones if done_line == line]
        what = f"line {line:#x}: ReadSectors {line_reads}, WriteDone at {done}"
        assert len(line_reads) == 2 and len(done) == 1, what
        assert line_reads[0][2] == 0xFF, what
        assert line_reads[1][0] > done[0] + env.to_host_delay, what
        assert line_reads[1][1] != line_reads[0][1], what
    dut._log.info(env.summary())
    env.check_link_quiet()
    env.finish("write_epoch_on_the_link")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def write_without_strobes(dut):
    """Writes whose only W beat has no strobe bit set: PARTIAL, MASK zero and an empty byte-enable slot, B OKAY.

    The testbench clears the master's strobes while each write is open, and a
    read of the line afterwards must find it unchanged.
    """
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(4, base=0xB00)
    headers = []
    take = env.link.to_host

    def to_host(cycle, packet):
        if packet.header.opcode == defs.OP_WRITE_SECTORS:
            header = packet.header
            headers.append((header.line, header.mask, header.partial, len(packet.slots), packet.slots[0]))
        take(cycle, packet)

    env.link.to_host = to_host
    for line in lines:
        dut.wstrb_clear.value = 1
        done = env.gpu.writes_done
        await write_accepted(env, line_address(line, 16), bytes(range(32)))
        while env.gpu.writes_done == done:
            await env.wait_cycles(1)
        dut.wstrb_clear.value = 0
        env.read(line_address(line), 2, 6)
        await env.drain()
    dut._log.info(f"WriteSectors {headers}; {env.summary()}")
    assert env.gpu.slverr_writes == 0
    assert headers == [(line, 0, True, 1, 0) for line in lines], \
        f"WriteSectors (line, mask, partial, slots, byte enables) {headers}"
    env.check_link_quiet()
    env.finish("write_without_strobes")
