"""GPU port: random reads, merging, granules, writes and back-pressure."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBurstType

from dv.model import defs
from dv.model.axi import granule_mask
from dv.model.memory import CheckError

from gpu_port_cover import ReappendThenAttach, export
from gpu_port_env import GpuPortEnv
from gpu_port_traffic import CPU_BASE_LINE, line_address, random_read, random_write, sector_read

TIMEOUT_US = 400


async def read_stream(env, count, lines, ids, pause=0.3):
    rng = env.rng
    for _ in range(count):
        line = rng.choice(lines)
        address, length, burst, size = random_read(rng, line)
        env.read(address, length, rng.choice(ids), burst, size)
        if rng.random() < pause:
            await env.wait_cycles(rng.randint(1, 6))
    return count


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reads_few_ids(dut):
    """Random 16- to 128-byte reads on four IDs over a few lines, so that many merge."""
    env = GpuPortEnv(dut)
    await env.start()
    env.req_ready_rate = 0.7
    lines = [CPU_BASE_LINE + i for i in range(24)]
    issued = await read_stream(env, 300, lines, range(4))
    await env.drain(issued, 0)
    export("reads_few_ids")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reads_many_ids(dut):
    """Random reads on many IDs over many lines, answered out of order."""
    env = GpuPortEnv(dut)
    await env.start()
    env.host.delay = (2, 120)
    lines = [CPU_BASE_LINE + 40 * i for i in range(200)]
    issued = await read_stream(env, 300, lines, range(0, 1024, 7), pause=0.1)
    await env.drain(issued, 0)
    export("reads_many_ids")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def merge_queued_and_followup(dut):
    """Reads to one line while its request is queued merge into it; after it is sent they go out as follow-ups."""
    env = GpuPortEnv(dut)
    await env.start()
    env.host.hold_all = True
    issued = 0
    attach_failures = []
    # The port sends no request for about 260 cycles after reset
    await env.wait_cycles(300)
    for index in range(8):
        line = CPU_BASE_LINE + 0x100 + index

        # merge while queued
        env.req_ready_rate = 0.0
        for sector in (0, 1):
            env.read(*sector_read(line, sector)[:2], arid=index, size=4)
            issued += 1
        await env.wait_for(lambda: env.ar_accepted == issued, 200, "reads accepted")
        await env.wait_cycles(8)
        before = len(env.host.log)
        env.req_ready_rate = 1.0

        def asked():
            union = 0
            for request in env.host.log[before:]:
                union |= request.mask
            return union

        try:
            await env.wait_for(lambda: asked() == 0x03, 1000, "requests of the two queued reads")
        except CheckError as error:
            raise CheckError(f"{error}: requests seen {[(r.tag, hex(r.line), hex(r.mask)) for r in env.host.log[before:]]}")
        await env.wait_cycles(10)
        first = env.host.log[before:]
        shape = [(r.line, r.mask) for r in first]
        # A request already offered on m_req must hold its mask, so the second read may follow up instead
        if shape == [(line, 0x03)]:
            env.coverage.event("read_merged")
        elif shape != [(line, 0x01), (line, 0x02)] or first[0].tag != first[1].tag:
            raise CheckError(f"line {line:#x}: two reads queued together gave requests "
                             f"{[(r.tag, hex(r.line), hex(r.mask)) for r in first]}, expected one with mask 0x03 "
                             f"or a follow-up on the first tag")
        before += len(first) - 1

        # a read inside the first request attaches without a request
        env.read(*sector_read(line, 1)[:2], arid=index + 200, size=4)
        issued += 1
        await env.wait_cycles(30)
        if len(env.host.log) != before + 1:
            raise CheckError(f"line {line:#x}: a read of sector 1 inside an outstanding request sent "
                             f"{[(r.tag, hex(r.line), hex(r.mask)) for r in env.host.log[before + 1:]]}")

        # follow-up after the request was sent
        sector = 2 + index % 6
        env.read(*sector_read(line, sector)[:2], arid=index + 100, size=4)
        issued += 1
        await env.wait_for(lambda: len(env.host.log) > before + 1, 1000, "follow-up request")
        await env.wait_cycles(4)
        follow = env.host.log[before + 1:]
        expected = [(first[0].tag, line, 1 << sector)]
        if [(r.tag, r.line, r.mask) for r in follow] != expected:
            raise CheckError(f"line {line:#x}: read of unrequested sector gave {[(r.tag, hex(r.line), hex(r.mask)) for r in follow]}, "
                             f"expected a follow-up {[(t, hex(lin), hex(m)) for t, lin, m in expected]}")

        # A read inside the most recent unanswered request attaches; one inside an
        # older unanswered request of the MSHR opens a new MSHR (the interface
        # specification, Requests that meet)
        for inside in (sector, 0):
            count = len(env.host.log)
            env.read(*sector_read(line, inside)[:2], arid=index + 300, size=4)
            issued += 1
            await env.wait_cycles(30)
            sent = [(r.tag, r.line, r.mask) for r in env.host.log[count:]]
            if inside == sector and sent:
                attach_failures.append(f"line {line:#x}: a read of sector {inside}, inside the most recent unanswered "
                                       f"request, sent {[(t, hex(lin), hex(m)) for t, lin, m in sent]}")
            if inside == 0:
                if len(sent) != 1 or sent[0][1] != line or sent[0][2] != 0x01 or sent[0][0] == first[0].tag:
                    attach_failures.append(f"line {line:#x}: a read of sector 0, inside an older unanswered request, "
                                           f"sent {[(t, hex(lin), hex(m)) for t, lin, m in sent]}, expected one request "
                                           f"with mask 0x1 on a new tag")
                else:
                    env.coverage.event("older_request_new_mshr")
    env.host.hold_all = False
    env.host.release(env.cycle)
    await env.drain(issued, 0)
    if attach_failures:
        raise CheckError(f"{len(attach_failures)} reads broke the attach rule, first: {attach_failures[0]}")
    export("merge_queued_and_followup")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def granule_change_in_flight(dut):
    """A request formed before GRANULE grows goes out at the old granule, and a follow-up after the change asks
    only the sectors of its granules that the MSHR has not requested (the interface specification, Request
    granule)."""
    env = GpuPortEnv(dut)
    await env.start()
    env.host.hold_all = True
    issued = 0
    await env.wait_cycles(300)

    def requests_since(count):
        return [(r.tag, r.line, r.mask) for r in env.host.log[count:]]

    def shown(requests):
        return [(tag, hex(line), hex(mask)) for tag, line, mask in requests]

    pairs = [(0, 1), (0, 3), (1, 2), (1, 3), (2, 3), (0, 2)]
    for index, (old, new) in enumerate(pairs):
        # read queued at the old granule, sent at the new one
        # The first pair starts from the granule in force at reset
        line = CPU_BASE_LINE + 0x180 + 2 * index
        if env.granule != old:
            env.set_granule(old)
        env.req_ready_rate = 0.0
        count = len(env.host.log)
        env.read(*sector_read(line, 1, 7)[:2], arid=index, size=4)
        issued += 1
        await env.wait_for(lambda: env.ar_accepted == issued, 200, "read accepted")
        await env.wait_cycles(8)
        env.set_granule(new)
        env.req_ready_rate = 1.0
        await env.wait_for(lambda: len(env.host.log) > count, 1000, "request of the queued read")
        await env.wait_cycles(10)
        expected = granule_mask(0xFE, old)
        sent = requests_since(count)
        if [(lin, mask) for _, lin, mask in sent] != [(line, expected)]:
            raise CheckError(f"granule {old} to {new}: a read of sectors 1 to 7 queued before the change sent "
                             f"{shown(sent)}, expected one request of mask {expected:#04x}")

        # follow-up after the change
        line += 1
        env.set_granule(old)
        count = len(env.host.log)
        env.read(*sector_read(line, 0)[:2], arid=index + 100, size=4)
        issued += 1
        await env.wait_for(lambda: len(env.host.log) > count, 1000, "first request")
        await env.wait_cycles(4)
        first = requests_since(count)
        requested = granule_mask(0x01, old)
        if [(lin, mask) for _, lin, mask in first] != [(line, requested)]:
            raise CheckError(f"granule {old}: a read of sector 0 sent {shown(first)}, expected one request "
                             f"of mask {requested:#04x}")
        env.set_granule(new)
        await env.wait_cycles(4)
        sector = defs.GRANULE_BYTES[old] // defs.SECTOR_BYTES
        count = len(env.host.log)
        env.read(*sector_read(line, sector)[:2], arid=index + 200, size=4)
        issued += 1
        await env.wait_for(lambda: len(env.host.log) > count, 1000, "follow-up request")
        await env.wait_cycles(4)
        expected = granule_mask(1 << sector, new) & ~requested
        follow = requests_since(count)
        if follow != [(first[0][0], line, expected)]:
            raise CheckError(f"granule {old} to {new}: a read of sector {sector} after the change sent "
                             f"{shown(follow)}, expected a follow-up on tag {first[0][0]} of mask {expected:#04x}")
        if granule_mask(expected, new) != expected:
            env.coverage.event("followup_after_granule_change")
    env.host.hold_all = False
    env.host.release(env.cycle)
    await env.drain(issued, 0)
    export("granule_change_in_flight")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def every_granule(dut):
    """Each granule rounds requests out to whole granules; extra sectors are discarded."""
    env = GpuPortEnv(dut)
    await env.start()
    issued = 0
    for granule in range(4):
        env.set_granule(granule)
        lines = [CPU_BASE_LINE + 0x400 * (granule + 1) + i for i in range(16)]
        issued += await read_stream(env, 120, lines, range(16), pause=0.2)
        await env.drain(issued, 0)
    export("every_granule")


async def epoch_traffic(env, lines, granule_change_rate=0.0):
    """240 writes and reads on few lines and 8 IDs; a write is followed by a read of its ID and line half the time."""
    rng = env.rng
    reads = writes = 0
    for _ in range(240):
        if granule_change_rate and rng.random() < granule_change_rate:
            env.set_granule(rng.randrange(4))
        line = rng.choice(lines)
        arid = rng.randrange(8)
        if rng.random() < 0.35:
            address, data, size = random_write(rng, line)
            env.write(address, data, arid, size=size)
            writes += 1
            if rng.random() < 0.5:
                # read after write on the same ID and line
                address, length, burst, size = random_read(rng, line)
                env.read(address, length, arid, burst, size)
                reads += 1
        else:
            address, length, burst, size = random_read(rng, line)
            env.read(address, length, arid, burst, size)
            reads += 1
        if rng.random() < 0.4:
            await env.wait_cycles(rng.randint(1, 10))
    await env.drain(reads, writes)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def writes_and_epochs(dut):
    """Writes mixed with reads on few lines; reads after a write's AW must see it, also on the same ID."""
    env = GpuPortEnv(dut)
    await env.start()
    env.set_granule(3)
    await epoch_traffic(env, [CPU_BASE_LINE + 0x2000 + i for i in range(6)])
    export("writes_and_epochs")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def epochs_old_answers(dut):
    """As writes_and_epochs, but the link model takes each answer's sectors when the request arrives and
    answers 20 to 150 cycles later, so a read served from a request older than a write misses the write."""
    env = GpuPortEnv(dut)
    await env.start()
    env.host.answer_at_request = True
    env.host.delay = (20, 150)
    await epoch_traffic(env, [CPU_BASE_LINE + 0x2100 + i for i in range(6)], granule_change_rate=0.05)
    export("epochs_old_answers")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def back_pressure(dut):
    """Random stalls on every AXI channel, on the request and write channels and on the answers."""
    env = GpuPortEnv(dut)
    await env.start()
    rng = env.rng
    env.axi_pauses(ar=0.3, aw=0.3, w=0.3, r=0.6, b=0.6)
    env.req_ready_rate = 0.4
    env.wrt_ready_rate = 0.4
    env.dat.gap = 0.3
    env.rsp.gap = 0.3
    lines = [CPU_BASE_LINE + 0x3000 + i for i in range(32)]
    reads = writes = 0
    for _ in range(250):
        line = rng.choice(lines)
        if rng.random() < 0.2:
            address, data, size = random_write(rng, line)
            env.write(address, data, rng.randrange(16), size=size)
            writes += 1
        else:
            address, length, burst, size = random_read(rng, line)
            env.read(address, length, rng.randrange(16), burst, size)
            reads += 1
    await env.drain(reads, writes, limit=40000)
    if not env.r_stalls or not env.b_stalls:
        raise CheckError("R or B was never stalled")
    export("back_pressure")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def write_epoch(dut):
    """A read accepted after a write's AW sees the write, though an older read of the line is still unanswered."""
    env = GpuPortEnv(dut)
    await env.start()
    rng = env.rng
    await env.wait_cycles(300)
    lines = [CPU_BASE_LINE + 0xB000 + index for index in range(8)]
    held = set(lines)
    env.host.hold_match = lambda request: request.line in held
    reads = writes = 0
    for index, line in enumerate(lines):
        env.set_granule(index % 4)
        # an older read whose answer waits
        env.read(line_address(line), 128, index, size=6)
        reads += 1
        await env.wait_for(lambda: any(r.line == line for r in env.host.log), 1000, "older read's request")
        held.discard(line)
        # the write, then a read of the same bytes on the write's ID
        offset = 16 * rng.randrange(8)
        env.write(line_address(line) + offset, bytes(rng.getrandbits(8) for _ in range(16)), index + 16, size=4)
        writes += 1
        await env.wait_for(lambda: env.aw_accepted == writes, 1000, "AW accepted")
        env.read(line_address(line) + offset, 16, index + 16, size=4)
        reads += 1
        await env.wait_cycles(rng.randint(0, 40))
    env.host.hold_match = None
    env.host.release(env.cycle)
    await env.drain(reads, writes)
    export("write_epoch")


async def settle(env, condition, limit):
    """Wait up to `limit` cycles for condition; True if it held."""
    for _ in range(limit):
        if condition():
            return True
        await env.wait_cycles(1)
    return condition()


def describe(requests):
    return [(request.tag, hex(request.mask)) for request in requests]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def write_closes_open_mshrs(dut):
    """A write closes both open read MSHRs of its line. Reads accepted after its AW, inside the sent
    requests or of unrequested sectors, send nothing until its WriteDone and then ask on a new tag."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(300)
    rng = env.rng
    # Answers carry the line as their request found it, so a read served from an old request misses the write
    env.host.answer_at_request = True
    env.host.hold_writes = True
    lines = [CPU_BASE_LINE + 0xC000 + 2 * index for index in range(8)]
    env.host.hold_match = lambda request: request.line in lines
    reads = writes = 0
    failures = []

    def line_requests(line, start):
        return [request for request in env.host.log[start:] if request.line == line]

    for index, line in enumerate(lines):
        granule = index % 2
        env.set_granule(granule)
        width = 1 << granule
        arid = 16 * index

        # MSHR T with a first request and a follow-up, then MSHR U for a read inside T's older request
        start = len(env.host.log)
        for first in (0, 2 * width, 0):
            count = len(line_requests(line, start))
            env.read(*sector_read(line, first)[:2], arid=arid, size=4)
            reads += 1
            arid += 1
            await env.wait_for(lambda: len(line_requests(line, start)) > count, 1000, "request of an older read")
        await env.wait_cycles(10)
        older = line_requests(line, start)
        old_tags = {request.tag for request in older}

        # the write, then reads that an open MSHR would otherwise take
        address, data, size = random_write(rng, line)
        env.write(address, data, 16 * index + 15, size=size)
        writes += 1
        await env.wait_for(lambda: env.aw_accepted == writes, 1000, "AW accepted")
        mark = len(env.host.log)
        needed = 0
        for sector, read_id in ((2 * width, 16 * index + 15), (0, arid), (6, arid + 1)):
            env.read(*sector_read(line, sector)[:2], arid=read_id, size=4)
            needed |= 1 << sector
            reads += 1
        asked = granule_mask(needed, granule)
        await env.wait_for(lambda: env.host.write_requests == writes, 1000, "WriteSectors sent")
        await env.wait_cycles(100)
        early = line_requests(line, mark)
        if early:
            failures.append(f"line {line:#x}: reads accepted after the write's AW sent {describe(early)} "
                            f"before its WriteDone (older requests {describe(older)})")

        # WriteDone: the reads ask on a tag of their own
        env.host.release(env.cycle, which=lambda request: request.write)

        def covered():
            union = 0
            for request in line_requests(line, mark):
                union |= request.mask
            return union & asked == asked

        if not await settle(env, covered, 1000):
            failures.append(f"line {line:#x}: after WriteDone the reads of sectors {needed:#04x} sent only "
                            f"{describe(line_requests(line, mark))}, older requests {describe(older)}")
        await env.wait_cycles(20)
        reused = [request for request in line_requests(line, mark) if request.tag in old_tags]
        if reused:
            failures.append(f"line {line:#x}: reads after the write asked {describe(reused)} on the tags of "
                            f"older requests {describe(older)} still unanswered")
        else:
            env.coverage.event("write_closed_mshrs")

    env.host.hold_match = None
    env.host.hold_writes = False
    env.host.release(env.cycle)
    await env.drain(reads, writes)
    if failures:
        raise CheckError(f"{len(failures)} lines broke the write epoch, first: {failures[0]}")
    export("write_closes_open_mshrs")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def one_request_per_read(dut):
    """A CPU store lands between a read's request and a later read that overlaps it: the later read
    takes every sector from one request, so it sees one copy of the line."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(300)
    rng = env.rng
    env.host.answer_at_request = True
    lines = [CPU_BASE_LINE + 0xC100 + 2 * index for index in range(12)]
    env.host.hold_match = lambda request: request.line in lines
    # (first sector, count) of the later read against an outstanding request of sectors 0 and 1
    shapes = [(1, 2), (0, 4), (1, 1), (0, 2), (1, 3), (2, 2)]
    reads = 0
    failures = []
    for index, line in enumerate(lines):
        first, count = shapes[index % len(shapes)]
        start = len(env.host.log)
        env.read(*sector_read(line, 0, 2)[:2], arid=2 * index, size=4)
        reads += 1
        await env.wait_for(lambda: any(request.line == line for request in env.host.log[start:]), 1000,
                           "first request")
        await env.wait_cycles(10)
        older = [request for request in env.host.log[start:] if request.line == line]

        # the store rewrites every byte, so a read built from two requests matches no copy
        written = {offset: rng.getrandbits(8) for offset in range(128)}
        env.host.cpu_store(line, written)
        env.memory.store(line, written)
        mark = len(env.host.log)
        env.read(*sector_read(line, first, count)[:2], arid=2 * index + 1, size=4)
        reads += 1
        mask = ((1 << count) - 1) << first
        await env.wait_cycles(60)
        sent = [request for request in env.host.log[mark:] if request.line == line]
        if mask & ~older[0].mask == 0:
            expected = []
        elif mask & older[0].mask == 0:
            expected = [(older[0].tag, mask)]
        else:
            expected = [(None, mask)]
        seen = [(request.tag, request.mask) for request in sent]
        good = len(seen) == len(expected) and all(
            mask_seen == mask_expected and (tag == tag_seen if tag is not None else tag_seen != older[0].tag)
            for (tag_seen, mask_seen), (tag, mask_expected) in zip(seen, expected))
        if not good:
            failures.append(f"line {line:#x}: a read of sectors {mask:#04x} after a request {describe(older)} "
                            f"sent {describe(sent)}, expected "
                            f"{[('new tag' if tag is None else tag, hex(m)) for tag, m in expected]}")
        elif expected and expected[0][0] is None:
            env.coverage.event("overlap_new_mshr")

    env.host.hold_match = None
    env.host.release(env.cycle)
    await env.drain(reads, 0)
    if failures:
        raise CheckError(f"{len(failures)} reads were not served from one request, first: {failures[0]}")
    export("one_request_per_read")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reads_with_cpu_stores(dut):
    """Random reads of 8 lines on 16 IDs while CPU stores rewrite whole lines, with answers taken when
    the request arrives: every read sees one copy of its line."""
    env = GpuPortEnv(dut)
    await env.start()
    rng = env.rng
    env.host.answer_at_request = True
    env.host.delay = (5, 100)
    lines = [CPU_BASE_LINE + 0x2200 + i for i in range(8)]
    reads = stores = 0
    for _ in range(300):
        if rng.random() < 0.05:
            env.set_granule(rng.randrange(4))
        address, length, burst, size = random_read(rng, rng.choice(lines))
        env.read(address, length, rng.randrange(16), burst, size)
        reads += 1
        if rng.random() < 0.3:
            await env.wait_cycles(rng.randint(1, 8))
        if rng.random() < 0.1:
            line = rng.choice(lines)
            written = {offset: rng.getrandbits(8) for offset in range(128)}
            env.host.cpu_store(line, written)
            env.memory.store(line, written)
            stores += 1
    await env.drain(reads, 0)
    if stores == 0:
        raise CheckError("no CPU store was made")
    export("reads_with_cpu_stores")


# Reads ready at a line's first answer, reads still waiting on its follow-up, and
# whether the late read shares an ID with the waiting ones
REAPPEND_SHAPES = [(1, 1, False), (1, 3, True), (2, 2, False), (1, 5, True), (3, 1, False), (2, 4, True)]


def sector_run(rng, low, high):
    """(first sector, count) of one or two sectors inside [low, high)."""
    count = rng.randint(1, min(2, high - low))
    return rng.randint(low, high - count), count


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reappend_then_attach(dut):
    """The answer to a line's first request walks its MSHR, and the walker re-appends the reads that wait
    on the follow-up. A late read inside the follow-up is issued at swept times after the answer, so that
    for each shape one attach comes in the cycle after the last re-append. Every read must return its data
    in ID order.
    The test fails if no attach ever follows a re-append to its MSHR in the cycle before."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(300)
    rng = env.rng
    monitor = ReappendThenAttach(dut, env.coverage)
    cocotb.start_soon(monitor.run())
    env.host.delay = (0, 0)
    env.host.hold_all = True
    reads = 0
    number = 0
    for ready, waiting, shared in REAPPEND_SHAPES:
        for lead in range(ready + waiting + 6):
            line = CPU_BASE_LINE + 0xD000 + 2 * number
            base = 16 * number
            number += 1
            cut = rng.randint(2, 6)
            first, first_count = sector_run(rng, 0, cut)
            later, later_count = sector_run(rng, cut, defs.SECTORS)
            if rng.random() < 0.5:
                first, first_count, later, later_count = later, later_count, first, first_count

            # the first request, and reads inside it
            start = len(env.host.log)
            env.read(*sector_read(line, first, first_count)[:2], arid=base, size=4)
            reads += 1
            await env.wait_for(lambda: len(env.host.log) > start, 1000, "first request")
            for index in range(1, ready):
                env.read(*sector_read(line, first + rng.randrange(first_count))[:2], arid=base + index, size=4)
                reads += 1
            await env.wait_cycles(10)

            # the follow-up, and reads inside it
            ids = [base + 4 + (index % 2 if shared else index) for index in range(waiting)]
            env.read(*sector_read(line, later, later_count)[:2], arid=ids[0], size=4)
            reads += 1
            await env.wait_for(lambda: len(env.host.log) > start + 1, 1000, "follow-up request")
            for arid in ids[1:]:
                sector, count = sector_run(rng, later, later + later_count)
                env.read(*sector_read(line, sector, count)[:2], arid=arid, size=4)
                reads += 1
            await env.wait_cycles(20)

            # the first answer, and the late read
            answer = env.host.log[start]
            env.host.release(env.cycle, which=lambda request: request is answer)
            await env.wait_cycles(lead)
            sector, count = sector_run(rng, later, later + later_count)
            env.read(*sector_read(line, sector, count)[:2], arid=ids[-1] if shared else base + 15, size=4)
            reads += 1
            await env.wait_cycles(30)
            env.host.release(env.cycle)
            await env.wait_for(lambda: env.model.outstanding() == 0, 2000, "reads of the line")

    env.host.hold_all = False
    await env.drain(reads, 0)
    env.log.info(f"{monitor.hits} attaches followed a re-append to their MSHR, over {number} lines")
    if not monitor.hits:
        raise CheckError(f"no attach followed a re-append to its MSHR in the cycle before, over {number} lines")
    export("reappend_then_attach")


# AWs the port must take ahead of their W data, rejected writes among them (the interface specification,
# Back-pressure)
AW_AHEAD = 4


async def watch_address_channels(dut, seen):
    """Count AW cycles offered but not taken, and W beats taken."""
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axi_awvalid.value) and not int(dut.s_axi_awready.value):
            seen["aw_held"] += 1
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            seen["w_beats"] += 1


def rejected_write_of(env, rng, line, awid):
    """A write crossing into the next line, or a FIXED write."""
    base = line_address(line)
    if rng.random() < 0.5:
        start = rng.randrange(80, defs.LINE_BYTES)
        length = rng.randint(defs.LINE_BYTES - start + 1, defs.LINE_BYTES - start + 48)
        env.write(base + start, bytes(rng.getrandbits(8) for _ in range(length)), awid, size=rng.choice((4, 5, 6)))
    else:
        length = 16 * rng.randint(2, 4)
        env.write(base + 16 * rng.randrange(4), bytes(rng.getrandbits(8) for _ in range(length)), awid,
                  burst=AxiBurstType.FIXED, size=4)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def addresses_ahead_of_data(dut):
    """Groups of AWs issued with their W data held back, rejected writes among them, are all taken without
    awready low; a read of another line is taken meanwhile; once W flows every write completes with its
    B in AW order per ID, and reads of the lines see the writes."""
    env = GpuPortEnv(dut)
    await env.start()
    rng = env.rng
    writer = env.axi.write_if
    # the AXI master would otherwise stop offering AWs two W beats into a write
    writer.aw_channel.queue_occupancy_limit = -1
    writer.w_channel.queue_occupancy_limit = -1
    seen = {"aw_held": 0, "w_beats": 0}
    cocotb.start_soon(watch_address_channels(dut, seen))

    lines = [CPU_BASE_LINE + 0xC000 + index for index in range(6)]
    other_lines = [CPU_BASE_LINE + 0xC040 + index for index in range(4)]
    reject_lines = [CPU_BASE_LINE + 0xC100 + 4 * index for index in range(4)]
    for line in reject_lines:
        env.host.forbidden_lines.update((line, line + 1))

    # g: legal write, r: rejected write; IDs from a small set so that B order within an ID matters
    groups = ["gggg", "grgr", "rgrg", "rrgg", "ggrg", "rrrr", "grrg", "rggg"]
    reads = writes = rejected = 0
    for number, group in enumerate(groups):
        assert len(group) <= AW_AHEAD
        writer.w_channel.pause = True
        held_before = seen["aw_held"]
        beats_before = seen["w_beats"]
        # each legal write of a group has a line of its own, so the read below waits on no other write
        group_lines = rng.sample(lines, group.count("g"))
        for kind in group:
            awid = rng.randrange(3)
            if kind == "r":
                rejected_write_of(env, rng, rng.choice(reject_lines), awid)
                rejected += 1
            else:
                written_line = group_lines.pop()
                address, data, size = random_write(rng, written_line)
                env.write(address, data, awid, size=size)
            writes += 1
        await env.wait_for(lambda: env.aw_accepted == writes, 10 * len(group),
                           f"group {number} ({group}) of AWs taken with W held back")
        if seen["aw_held"] != held_before:
            raise CheckError(f"group {number} ({group}): awready low for {seen['aw_held'] - held_before} cycles "
                             f"while the AWs waited")
        if seen["w_beats"] != beats_before:
            raise CheckError(f"group {number} ({group}): {seen['w_beats'] - beats_before} W beats taken while held")

        # a read of a line that no write touches goes ahead of the held data
        env.read(line_address(rng.choice(other_lines)), 64, 8 + rng.randrange(4), size=6)
        reads += 1
        await env.wait_for(lambda: env.ar_accepted == reads, 20, f"group {number}: read of another line taken")
        # a read of the last line written, whose AW may still wait behind a rejected one, must see it
        env.read(line_address(written_line), defs.LINE_BYTES, rng.randrange(3), size=6)
        reads += 1
        await env.wait_cycles(30)

        writer.w_channel.pause = False
        await env.wait_for(lambda: env.ar_accepted == reads and env.model.outstanding() == 0, 3000,
                           f"group {number} ({group}) completed")
        env.coverage.event("aw_ahead_of_w")

    for line in lines:
        env.read(line_address(line), defs.LINE_BYTES, rng.randrange(3), size=6)
        reads += 1
    await env.drain(reads, writes)
    if env.model.slverr_writes != rejected:
        raise CheckError(f"{env.model.slverr_writes} writes got SLVERR, expected the {rejected} rejected")
    export("addresses_ahead_of_data")
