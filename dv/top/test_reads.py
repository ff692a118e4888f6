"""GPU reads of CPU memory while the CPU caches write the same lines."""

from collections import defaultdict

import cocotb
from cocotbext.axi import AxiLockType, AxiResp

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
    """Reads on four AXI IDs, mixing client hits with misses behind CPU stores: R in AR order per ID.

    Both PHY lanes pass flits straight on (delay 0).
    """
    env = Loopback(dut, ddr_latency=60, to_host_delay=0, to_device_delay=0)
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


def narrow_read(env, rng, lines, arid=None):
    """A burst of 1- to 8-byte beats covering 16 to 128 bytes of one line, INCR or WRAP."""
    line = rng.choice(lines)
    size = rng.randrange(4)
    beat = 1 << size
    if rng.random() < 0.5:
        beats = rng.choice((2, 4, 8, 16))
        offset = beat * rng.randrange(128 // beat)
        if (offset // (beats * beat) + 1) * beats * beat > 128:
            beats = 2
        return env.read(line_address(line, offset), beats, size, burst=defs.BURST_WRAP, arid=arid)
    total = rng.randint(16, 128)
    offset = rng.randrange(128 - total + 1)
    beats = (offset % beat + total + beat - 1) // beat
    return env.read(line_address(line, offset), beats, size, arid=arid)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def narrow_bursts(dut):
    """Reads with beats of 1 to 8 bytes, up to 128 one-byte beats, INCR and WRAP, under CPU stores.

    The PHY lanes delay flits by 24 and 13 cycles.
    """
    env = Loopback(dut, to_host_delay=defs.PHY_MAX_DELAY, to_device_delay=13)
    await env.start()
    lines = env.cpu_lines(16, base=0x240)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines[:8], think=40)
    rng = env.rng
    for _ in range(int(120 * scale())):
        narrow_read(env, rng, lines)
        if rng.random() < 0.3:
            await env.wait_cycles(rng.randint(1, 20))
    await env.drain()
    dut._log.info(env.summary())
    assert env.gpu.rejected_reads == 0, "a narrow burst inside one line was rejected"
    env.check_link_quiet()
    env.finish("narrow_bursts")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def exclusive_and_attributes(dut):
    """Reads and writes with the lock, cache and protection fields set: ignored, and exclusives get OKAY."""
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(8, base=0x280)
    rng = env.rng
    tasks = []
    for _ in range(int(40 * scale())):
        line = rng.choice(lines)
        attributes = dict(lock=rng.choice((AxiLockType.NORMAL, AxiLockType.EXCLUSIVE)), cache=rng.randrange(16),
                          prot=rng.randrange(8))
        offset = 16 * rng.randrange(8)
        if rng.random() < 0.5:
            tasks.append(cocotb.start_soon(env.axi.read(line_address(line, offset), 16, arid=env.new_id(), size=4,
                                                        **attributes)))
        else:
            data = bytes(rng.getrandbits(8) for _ in range(16))
            tasks.append(cocotb.start_soon(env.axi.write(line_address(line, offset), data, awid=env.new_id(),
                                                         size=4, **attributes)))
        await env.wait_cycles(rng.randint(1, 10))
    responses = [(await task).resp for task in tasks]
    await env.drain()
    dut._log.info(env.summary())
    assert set(responses) == {AxiResp.OKAY}, f"responses {sorted(set(responses))}, expected OKAY only"
    env.check_link_quiet()
    env.finish("exclusive_and_attributes")


async def peak_outstanding(env, peak):
    while True:
        await env.wait_cycles(1)
        peak["reads"] = max(peak["reads"], sum(len(queue) for queue in env.gpu.reads.values()))


def watch_line_timing(env):
    """Per line: AR cycles, ReadSectors tags, the first answer's arrival and the first R beat."""
    timing = {"ar": defaultdict(list), "requests": defaultdict(list), "answer": {}, "data": {}}
    tag_lines = {}
    id_lines = {}
    take_ar, take_r = env.gpu.ar, env.gpu.r
    take_request, take_answer = env.link.to_host, env.link.to_device

    def ar(cycle, arid, burst):
        timing["ar"][burst.line].append(cycle)
        id_lines[arid] = burst.line
        return take_ar(cycle, arid, burst)

    def r(cycle, rid, rdata, rresp, rlast):
        timing["data"].setdefault(id_lines.get(rid), cycle)
        return take_r(cycle, rid, rdata, rresp, rlast)

    def to_host(cycle, packet):
        header = packet.header
        if header.opcode == defs.OP_READ_SECTORS:
            tag_lines[header.tag] = header.line
            timing["requests"][header.line].append(header.tag)
        take_request(cycle, packet)

    def to_device(cycle, packet):
        header = packet.header
        if header.opcode in (defs.OP_READ_DATA, defs.OP_READ_ERROR) and header.tag in tag_lines:
            timing["answer"].setdefault(tag_lines[header.tag], cycle)
        take_answer(cycle, packet)

    env.gpu.ar, env.gpu.r = ar, r
    env.link.to_host, env.link.to_device = to_host, to_device
    return timing


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def full_mshrs_and_waiters(dut):
    """Reads past the MSHRs, then past the waiter slots; the AR channel stalls and drops nothing.

    At 256 MSHRs and 1,024 waiter slots: first one sector read each of 300
    lines at a DDR latency of 300, one ReadSectors a line. Then six reads each
    of one sector of 200 lines at a DDR latency of 1,500. The reads that stall
    at AR enter as R frees waiter slots. A top built with fewer MSHRs reads
    fewer lines, in the same proportion to its MSHRs and waiter slots.

    A stalled read may be taken near or after its line's answer, and the
    specification (Interface, Requests that meet, reads merging into one MSHR)
    then decides per read: taken at least three cycles before the answer
    arrives it joins, taken after another read of that answer has had an R
    beat it opens a new MSHR, and in between either is allowed. At 64 MSHRs
    the intake resumes only a few lines ahead of the answers, so some reads
    fall in between and their lines take a second ReadSectors.
    """
    mshrs = int(dut.MSHRS.value)
    env = Loopback(dut, ddr_latency=300, watchdog_cycles=8000)
    await env.start()
    timing = watch_line_timing(env)
    rng = env.rng
    peaks = []
    phases = ((300 * mshrs // 256, 1, 300, 0x1400), (200 * mshrs // 256, 6, 1500, 0x1600))
    late = []
    between = 0
    for count, rounds, latency, base in phases:
        env.home.ddr_latency = latency
        lines = env.cpu_lines(count, base=base)
        sectors = {line: rng.randrange(8) for line in lines}
        peak = {"reads": 0}
        watch = cocotb.start_soon(peak_outstanding(env, peak))
        for _ in range(rounds):
            for line in lines:
                env.read(line_address(line, 16 * sectors[line]), 1, 4)
        await env.drain(limit=40000)
        watch.cancel()
        peaks.append(peak["reads"])
        for line in lines:
            answer, data = timing["answer"][line], timing["data"][line]
            taken = timing["ar"][line]
            must_join = [cycle for cycle in taken[1:] if cycle <= answer - 3]
            must_open = [cycle for cycle in taken[1:] if cycle > data]
            requests = len(timing["requests"][line])
            between += len(taken) - 1 - len(must_join) - len(must_open)
            what = (f"line {line:#x} read {rounds} times, AR at {taken}, answer at {answer}, "
                    f"first data at {data}: {requests} ReadSectors")
            assert requests <= len(taken) - len(must_join), what
            assert requests >= 1 + bool(must_open), what
            if requests > 1:
                late.append(line)
    dut._log.info(f"most reads outstanding {peaks}; {between} reads taken near their answer; "
                  f"lines with a second ReadSectors {[hex(line) for line in late]}; {env.summary()}")
    reads = sum(count * rounds for count, rounds, _, _ in phases)
    assert env.gpu.reads_done == env.gpu.read_count == reads
    env.check_link_quiet()
    env.finish("full_mshrs_and_waiters")


def capture_read_requests(env):
    """Every ReadSectors on the link from now on, as (tag, line, mask)."""
    seen = []
    take = env.link.to_host

    def to_host(cycle, packet):
        header = packet.header
        if header.opcode == defs.OP_READ_SECTORS:
            seen.append((header.tag, header.line, header.mask))
        take(cycle, packet)

    env.link.to_host = to_host
    return seen


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def merge_rule_sequence(dut):
    """Reads of one line, 50 cycles apart at a DDR latency of 300, follow the specification's merge rule.

    Sector 0 opens an MSHR. Sectors 1 and 2 are unrequested, a follow-up.
    Sectors 0 and 1 are neither all in the latest request nor all
    unrequested, so a second MSHR opens. Sector 1 lies in its latest request
    and joins. Sector 7 is a follow-up of the second MSHR. Sector 0 is then not
    in its latest request, so a third MSHR opens.
    """
    env = Loopback(dut, ddr_latency=300)
    await env.start()
    lines = env.cpu_lines(4, base=0x1800)
    seen = capture_read_requests(env)
    steps = ((0, 1), (1, 2), (0, 2), (1, 1), (7, 1), (0, 1))
    for line in lines:
        for sector, count in steps:
            env.read(line_address(line, 16 * sector), count, 4)
            await env.wait_cycles(50)
    await env.drain()
    for line in lines:
        requests = [(tag, mask) for tag, request_line, mask in seen if request_line == line]
        masks = [mask for _, mask in requests]
        tags = [tag for tag, _ in requests]
        what = f"line {line:#x}: ReadSectors {[(tag, hex(mask)) for tag, mask in requests]}"
        assert masks == [0x01, 0x06, 0x03, 0x80, 0x01], what
        assert tags[0] == tags[1] and tags[2] == tags[3], what
        assert len({tags[0], tags[2], tags[4]}) == 3, what
    dut._log.info(env.summary())
    env.check_link_quiet()
    env.finish("merge_rule_sequence")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def read_after_data_returned(dut):
    """A read of a sector whose request has already returned data on R opens a new MSHR.

    Four reads on four IDs join one request for one sector while R is held.
    Once the answer is in, R is let go until at least one of them has its
    data and held again, so the MSHR still has waiters. A fifth read of the
    same sector must then not join the answered request (Interface, Requests
    that meet, reads merging into one MSHR), so the line takes a second
    ReadSectors with another tag.
    """
    env = Loopback(dut, ddr_latency=100, backpressure=0)
    await env.start()
    timing = watch_line_timing(env)
    r_channel = env.axi.read_if.r_channel
    joined = 4
    lines = env.cpu_lines(6, base=0x1900)
    for line in lines:
        sector = env.rng.randrange(8)
        address = line_address(line, 16 * sector)
        r_channel.pause = True
        done = env.gpu.reads_done
        for _ in range(joined):
            env.read(address, 1, 4)
        await env.wait_until(lambda: line in timing["answer"], 2000, f"answer for line {line:#x}")
        await env.wait_until(lambda: int(dut.s_axi_rvalid.value), 200, f"R for line {line:#x}")
        r_channel.pause = False
        await env.wait_until(lambda: env.gpu.reads_done > done, 200, f"first R beat of line {line:#x}")
        r_channel.pause = True
        served = env.gpu.reads_done - done
        assert served < joined, f"line {line:#x}: all {joined} reads served before the late read, so it tests nothing"
        await env.wait_cycles(2)
        env.read(address, 1, 4)
        await env.wait_cycles(env.rng.randint(8, 40))
        r_channel.pause = False
        await env.drain()
        tags = timing["requests"][line]
        what = f"line {line:#x}: {served} of {joined} reads served first, then a late read; ReadSectors tags {tags}"
        assert len(tags) == 2 and tags[0] != tags[1], what
    dut._log.info(env.summary())
    assert env.gpu.reads_done == env.gpu.read_count == len(lines) * (joined + 1)
    env.check_link_quiet()
    env.finish("read_after_data_returned")
