"""GPU port: error answers, late answers, rejected bursts, link down and reset in traffic."""

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBurstType

from dv.model import defs
from dv.model.axi import Burst
from dv.model.memory import CheckError

from gpu_port_cover import export
from gpu_port_env import MSHRS, WALK_DELAY_CYCLES, GpuPortEnv
from gpu_port_traffic import CPU_BASE_LINE, line_address, random_read, random_write, sector_read

TIMEOUT_US = 600
STARTUP_CYCLES = 300


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def read_errors(dut):
    """ReadError fails every waiter of its request with SLVERR; other lines are unaffected."""
    env = GpuPortEnv(dut)
    await env.start()
    rng = env.rng
    error_lines = [CPU_BASE_LINE + 0x4000 + index for index in range(6)]
    good_lines = [CPU_BASE_LINE + 0x4100 + index for index in range(10)]
    mixed_lines = [CPU_BASE_LINE + 0x4200 + index for index in range(6)]
    env.host.error_lines = set(error_lines)
    env.host.random_error_lines = set(mixed_lines)
    env.host.error_rate = 0.3
    issued = 0
    for _ in range(300):
        group = rng.random()
        line = rng.choice(error_lines if group < 0.3 else good_lines if group < 0.7 else mixed_lines)
        address, length, burst, size = random_read(rng, line)
        env.read(address, length, rng.randrange(12), burst, size)
        issued += 1
        if rng.random() < 0.3:
            await env.wait_cycles(rng.randint(1, 8))
    await env.drain(issued, 0)
    if env.model.slverr_reads == 0:
        raise CheckError("no read failed")
    export("read_errors")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def late_answers(dut):
    """An answer held back while the others of its MSHR arrive keeps the MSHR, and its tag, in use."""
    env = GpuPortEnv(dut, watchdog_cycles=6000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    lines = [CPU_BASE_LINE + 0x5000 + 2 * index for index in range(8)]
    held_masks = {}
    issued = 0
    for index, line in enumerate(lines):
        held_masks[line] = 0x01 if index % 2 == 0 else 0x02
    env.host.hold_match = lambda request: held_masks.get(request.line) == request.mask
    for line in lines:
        count = len(env.host.log)
        env.read(*sector_read(line, 0)[:2], arid=line % 16, size=4)
        issued += 1
        await env.wait_for(lambda: len(env.host.log) > count, 1000, "first request")
        env.read(*sector_read(line, 1)[:2], arid=(line + 1) % 16, size=4)
        issued += 1
        await env.wait_for(lambda: len(env.host.log) > count + 1, 1000, "follow-up request")
        first, follow = env.host.log[count:count + 2]
        if first.tag != follow.tag:
            raise CheckError(f"line {line:#x}: follow-up on tag {follow.tag}, first request on tag {first.tag}")

    # churn through every free MSHR while the held answers wait
    churn_lines = [CPU_BASE_LINE + 0x6000 + index for index in range(700)]
    for line in churn_lines:
        env.read(line_address(line), 128, rng.randrange(16, 64), size=6)
        issued += 1
    await env.wait_for(lambda: env.ar_accepted == issued and env.model.outstanding() == len(lines), 20000,
                       "churn reads answered")
    await env.wait_cycles(50)
    waiting = sorted(record.burst.line for queue in env.model.reads.values() for record in queue)
    if waiting != sorted(lines):
        raise CheckError(f"reads still open {[hex(line) for line in waiting]}, expected one per held answer")
    env.coverage.event("answer_held_others_arrived")
    env.host.hold_match = None
    env.host.release(env.cycle)
    await env.drain(issued, 0)
    export("late_answers")


def rejected_read_cases(rng, line):
    """AR fields (address, length, burst, size) of reads the slave must reject, each inside line and line + 1."""
    base = line_address(line)
    cases = [
        (base + 16 * rng.randrange(8), 16 * rng.randint(1, 3), AxiBurstType.FIXED, 4),
        (base + 96, 64, AxiBurstType.INCR, 4),
        (base + 64, 128, AxiBurstType.INCR, 6),
        (base + 120, 16, AxiBurstType.INCR, 3),
        (base + 32, 48, AxiBurstType.WRAP, 4),
    ]
    return cases


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def rejected_reads(dut):
    """FIXED, line-crossing, badly formed WRAP and over-wide reads get SLVERR and never reach the link."""
    env = GpuPortEnv(dut)
    await env.start()
    rng = env.rng
    reject_lines = [CPU_BASE_LINE + 0x7000 + 4 * index for index in range(12)]
    for line in reject_lines:
        env.host.forbidden_lines.update((line, line + 1))
    good_lines = [CPU_BASE_LINE + 0x7100 + index for index in range(12)]
    reads = 0
    for line in reject_lines:
        for address, length, burst, size in rejected_read_cases(rng, line):
            beats = (length + (address % (1 << size)) + (1 << size) - 1) >> size
            if Burst(address, beats - 1, size, int(burst)).accepted():
                raise CheckError(f"test case {address:#x} {length} {burst} {size} is a legal burst")
            env.read(address, length, rng.randrange(8), burst, size)
            reads += 1
            address, length, burst, size = random_read(rng, rng.choice(good_lines))
            env.read(address, length, rng.randrange(8), burst, size)
            reads += 1
        await env.wait_cycles(rng.randint(0, 20))
    await env.drain(reads, 0)

    # size over 64 bytes, which the AXI master cannot form itself
    for index, line in enumerate(reject_lines[:4]):
        env.raw_read(900 + index, line_address(line), 0, 7, AxiBurstType.INCR)
        reads += 1
        await env.wait_cycles(4)
    await env.drain(reads, 0)
    if env.model.rejected_reads != 5 * len(reject_lines) + 4:
        raise CheckError(f"{env.model.rejected_reads} rejected reads seen")
    export("rejected_reads")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def rejected_writes(dut):
    """Line-crossing and FIXED writes get SLVERR after their W beats are taken, and never reach the link."""
    env = GpuPortEnv(dut)
    await env.start()
    rng = env.rng
    env.axi_pauses(w=0.5)
    reject_lines = [CPU_BASE_LINE + 0x7400 + 4 * index for index in range(12)]
    for line in reject_lines:
        env.host.forbidden_lines.update((line, line + 1))
    good_lines = [CPU_BASE_LINE + 0x7500 + index for index in range(12)]
    writes = 0
    for line in reject_lines:
        env.write(line_address(line) + 100, bytes(rng.getrandbits(8) for _ in range(60)), rng.randrange(8), size=4)
        env.write(line_address(line) + 16, bytes(rng.getrandbits(8) for _ in range(32)), rng.randrange(8),
                  burst=AxiBurstType.FIXED, size=4)
        address, data, size = random_write(rng, rng.choice(good_lines))
        env.write(address, data, rng.randrange(8), size=size)
        writes += 3
        await env.wait_cycles(rng.randint(0, 20))
    await env.drain(0, writes)
    export("rejected_writes")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_down(dut):
    """Link down fails every sent or queued read and every sent write, and reads taken while down;
    writes not yet sent are held and sent once the link is up."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.host.hold_all = True
    env.host.hold_writes = True
    lines = [CPU_BASE_LINE + 0x8000 + index for index in range(40)]
    write_lines = [CPU_BASE_LINE + 0x8100 + index for index in range(8)]
    queued_lines = [CPU_BASE_LINE + 0x8140 + index for index in range(8)]
    held_lines = [CPU_BASE_LINE + 0x8180 + index for index in range(8)]
    down_lines = [CPU_BASE_LINE + 0x8200 + index for index in range(16)]
    reads = writes = 0

    # reads and writes sent, answers held
    for _ in range(120):
        address, length, burst, size = random_read(rng, rng.choice(lines))
        env.read(address, length, rng.randrange(32), burst, size)
        reads += 1
    for line in write_lines:
        address, data, size = random_write(rng, line)
        env.write(address, data, rng.randrange(32), size=size)
        writes += 1
    await env.wait_for(lambda: env.ar_accepted == reads and env.aw_accepted == writes, 3000, "bursts accepted")
    await env.wait_cycles(200)
    requested = {}
    for requests in env.host.read_tags.values():
        for request in requests:
            requested[request.line] = requested.get(request.line, 0) | request.mask
    for queue in env.model.reads.values():
        for record in queue:
            needed = record.burst.sector_mask()
            if requested.get(record.burst.line, 0) & needed != needed:
                raise CheckError(f"read of line {record.burst.line:#x} sectors {needed:#04x} has no request sent")
    if len(env.host.write_tags) != writes:
        raise CheckError(f"{len(env.host.write_tags)} WriteSectors sent for {writes} writes")

    # reads whose requests wait behind m_req
    env.req_ready_rate = 0.0
    sent_before = len(env.host.log)
    for line in queued_lines:
        address, length, burst, size = random_read(rng, line)
        env.read(address, length, rng.randrange(32), burst, size)
        reads += 1
    await env.wait_for(lambda: env.ar_accepted == reads, 1000, "queued reads accepted")

    # Writes taken with their W data held back cannot be sent yet. The port may wait for one write's
    # W data before it takes the next AW, so those left behind are taken while the link is down.
    env.axi_pauses(w=1.0)
    for line in held_lines[:4]:
        address, data, size = random_write(rng, line)
        env.write(address, data, rng.randrange(32), size=size)
    await env.wait_for(lambda: env.aw_accepted > writes, 1000, "first held write accepted")
    writes += 4
    await env.wait_cycles(20)
    if len(env.host.log) != sent_before:
        raise CheckError(f"{len(env.host.log) - sent_before} ReadSectors taken while m_req was not ready")

    await env.take_link_down()
    down_cycle = env.cycle
    env.req_ready_rate = 1.0
    for queue in env.model.reads.values():
        for record in queue:
            record.must_fail = True
    env.coverage.event("read_slverr_link_down")
    env.coverage.event("write_slverr_link_down")
    env.host.forbidden_lines.update(down_lines)
    await env.wait_cycles(LINK_DOWN_QUIET)
    for _ in range(40):
        address, length, burst, size = random_read(rng, rng.choice(down_lines))
        env.read(address, length, rng.randrange(32), burst, size)
        reads += 1
    for line in held_lines[4:]:
        address, data, size = random_write(rng, line)
        env.write(address, data, rng.randrange(32), size=size)
        writes += 1
    # The port may hold W back once it has no room for more held writes
    env.axi_pauses()
    await env.wait_for(lambda: env.ar_accepted == reads and not any(env.model.reads.values())
                       and env.model.slverr_writes == len(write_lines), 5000,
                       "every read and every sent write answered while the link is down")
    await env.wait_cycles(200)
    if env.model.reads_done - env.model.slverr_reads != 0:
        raise CheckError(f"{env.model.reads_done - env.model.slverr_reads} reads succeeded with the link down")
    if env.model.slverr_writes != len(write_lines):
        raise CheckError(f"{env.model.slverr_writes} writes failed at link down, expected the {len(write_lines)} sent")
    open_writes = sorted(record.burst.line for queue in env.model.writes.values() for record in queue)
    taken = sorted(record.burst.line for record in env.write_records if record.burst.line in held_lines)
    if open_writes != taken:
        raise CheckError(f"writes open while down {[hex(line) for line in open_writes]}, expected every held "
                         f"write taken so far {[hex(line) for line in taken]}")

    # held writes go out once each after bring-up; reads of their lines must see them
    env.host.hold_all = False
    env.host.hold_writes = False
    env.host.forbidden_lines.difference_update(down_lines)
    up_cycle = env.cycle
    write_requests = env.host.write_requests
    await env.bring_up()
    fresh = [CPU_BASE_LINE + 0x8300 + index for index in range(20)]
    fresh_writes = 0
    for _ in range(100):
        address, length, burst, size = random_read(rng, rng.choice(fresh + lines + held_lines + down_lines))
        env.read(address, length, rng.randrange(32), burst, size)
        reads += 1
        if rng.random() < 0.05:
            address, data, size = random_write(rng, rng.choice(fresh))
            env.write(address, data, rng.randrange(32), size=size)
            writes += 1
            fresh_writes += 1
    slverr_before = env.model.slverr_reads
    await env.drain(reads, writes)
    if env.model.slverr_reads != slverr_before:
        raise CheckError(f"{env.model.slverr_reads - slverr_before} reads failed after the link came back")
    if env.model.slverr_writes != len(write_lines):
        raise CheckError(f"{env.model.slverr_writes - len(write_lines)} writes failed after the link came back")
    held = [record for record in env.write_records if record.burst.line in held_lines]
    if len(held) != len(held_lines):
        raise CheckError(f"{len(held)} writes to the held lines accepted, expected {len(held_lines)}")
    before_down = sum(1 for record in held if record.cycle < down_cycle)
    if before_down == 0 or before_down == len(held):
        raise CheckError(f"{before_down} of {len(held)} held writes accepted before the link went down, "
                         f"so one of the two cases was not run")
    for record in held:
        if record.sent_cycle is None or record.sent_cycle < up_cycle:
            raise CheckError(f"held write {record.number} to line {record.burst.line:#x} sent at cycle "
                             f"{record.sent_cycle}, before the link came up at {up_cycle}")
    if env.host.write_requests - write_requests != len(held_lines) + fresh_writes:
        raise CheckError(f"{env.host.write_requests - write_requests} WriteSectors after bring-up for "
                         f"{len(held_lines)} held and {fresh_writes} new writes")
    export("link_down")


LINK_DOWN_QUIET = 20


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset in the middle of traffic, an AR offered in the first cycle after reset, then clean traffic."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    lines = [CPU_BASE_LINE + 0x9000 + index for index in range(32)]
    env.host.hold_match = lambda request: rng.random() < 0.2
    for _ in range(150):
        line = rng.choice(lines)
        if rng.random() < 0.2:
            address, data, size = random_write(rng, line)
            env.write(address, data, rng.randrange(16), size=size)
        else:
            address, length, burst, size = random_read(rng, line)
            env.read(address, length, rng.randrange(16), burst, size)
    await env.wait_cycles(150)
    if env.model.outstanding() == 0:
        raise CheckError("no traffic outstanding at reset")
    env.coverage.event("reset_in_traffic")
    env.host.hold_match = None
    await env.reset(first_read=(line_address(CPU_BASE_LINE + 0x9100), 64, 3))
    reads = 1
    writes = 0
    await env.bring_up()
    fresh = [CPU_BASE_LINE + 0x9200 + index for index in range(24)]
    for _ in range(150):
        line = rng.choice(fresh)
        if rng.random() < 0.2:
            address, data, size = random_write(rng, line)
            env.write(address, data, rng.randrange(16), size=size)
            writes += 1
        else:
            address, length, burst, size = random_read(rng, line)
            env.read(address, length, rng.randrange(16), burst, size)
            reads += 1
    await env.drain(reads, writes)
    export("reset_in_traffic")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def statistics_error_bursts(dut):
    """stat_read and stat_write count every AR and AW taken, also the rejected bursts, the reads taken
    while the link is down and an AR taken in the first cycle after reset."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    reject_lines = [CPU_BASE_LINE + 0xF000 + 4 * index for index in range(8)]
    for line in reject_lines:
        env.host.forbidden_lines.update((line, line + 1))
    good_lines = [CPU_BASE_LINE + 0xF100 + index for index in range(8)]
    reads = writes = 0
    failures = []

    # rejected bursts between legal ones
    for line in reject_lines:
        address, length, burst, size = rng.choice(rejected_read_cases(rng, line))
        env.read(address, length, rng.randrange(8), burst, size)
        env.write(line_address(line) + 100, bytes(rng.getrandbits(8) for _ in range(60)), rng.randrange(8), size=4)
        address, length, burst, size = random_read(rng, rng.choice(good_lines))
        env.read(address, length, rng.randrange(8), burst, size)
        address, data, size = random_write(rng, rng.choice(good_lines))
        env.write(address, data, rng.randrange(8), size=size)
        reads += 2
        writes += 2
        await env.wait_cycles(rng.randint(0, 10))
    await env.drain(reads, writes)
    try:
        env.check_statistics_exact()
    except CheckError as error:
        failures.append(f"after rejected bursts: {error}")

    # reads taken while the link is down
    down_lines = [CPU_BASE_LINE + 0xF200 + index for index in range(8)]
    env.host.forbidden_lines.update(down_lines)
    await env.take_link_down()
    await env.wait_cycles(LINK_DOWN_QUIET)
    for _ in range(12):
        address, length, burst, size = random_read(rng, rng.choice(down_lines))
        env.read(address, length, rng.randrange(8), burst, size)
        reads += 1
    await env.drain(reads, writes)
    try:
        env.check_statistics_exact()
    except CheckError as error:
        failures.append(f"after reads with the link down: {error}")

    # an AR taken in the first cycle after reset, with the link still down
    await env.reset(first_read=(line_address(CPU_BASE_LINE + 0xF300), 64, 5))
    await env.bring_up()
    await env.drain(1, 0)
    try:
        env.check_statistics_exact()
    except CheckError as error:
        failures.append(f"after an AR in the first cycle after reset: {error}")
    if failures:
        raise CheckError("; ".join(failures))
    export("statistics_error_bursts")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_with_followup_held(dut):
    """One of an MSHR's two requests fails while the other is held: the waiters of the failed request get
    SLVERR, the others wait, and the tag stays in use while 300 other reads cycle the free MSHRs."""
    env = GpuPortEnv(dut, watchdog_cycles=6000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.set_granule(1)
    lines = [CPU_BASE_LINE + 0x9400 + 2 * index for index in range(8)]
    held = {line for line in lines}
    failing = {}
    env.host.hold_match = lambda request: request.line in held
    env.host.error_match = lambda request: failing.get(request.line) == request.mask
    reads = 0
    doomed = []
    spared = []
    for index, line in enumerate(lines):
        # first request 0x03 with two waiters, follow-up 0x0c with two more
        start = len(env.host.log)
        records = []
        for sector in (0, 1, 2, 3):
            # Every other line puts one waiter of each request on one ID, so an SLVERR waits behind an OKAY
            arid = 8 * index + (0 if index % 2 and sector == 3 else sector)
            env.read(*sector_read(line, sector)[:2], arid=arid, size=4)
            reads += 1
            await env.wait_for(lambda: env.ar_accepted == reads, 1000, "read accepted")
            records.append(env.model.reads[arid][-1])
            await env.wait_cycles(rng.randint(8, 16))
        requests = [(request.tag, request.mask) for request in env.host.log[start:] if request.line == line]
        if len({tag for tag, _ in requests}) != 1 or sorted(mask for _, mask in requests) != [0x03, 0x0C]:
            raise CheckError(f"line {line:#x}: four reads at a 32-byte granule sent {requests}, expected "
                             f"masks 0x3 and 0xc on one tag")
        failed_mask = 0x03 if index % 2 == 0 else 0x0C
        failing[line] = failed_mask
        for sector, record in enumerate(records):
            if failed_mask >> sector & 1:
                record.must_fail = True
                record.may_fail = True
                doomed.append(record)
            else:
                spared.append(record)

    # the failing requests are answered, their partners stay held
    env.host.release(env.cycle, which=lambda request: failing.get(request.line) == request.mask)
    await env.wait_for(lambda: all(record.done for record in doomed if record.id not in
                                   {other.id for other in spared}), 2000, "SLVERR of the failed requests")
    env.coverage.event("error_with_followup_held")

    churn = [CPU_BASE_LINE + 0x9800 + index for index in range(300)]
    for line in churn:
        env.read(line_address(line), 128, rng.randrange(100, 164), size=6)
        reads += 1
    await env.wait_for(lambda: env.ar_accepted == reads and all(
        not queue or all(record.burst.line in held for record in queue) for queue in env.model.reads.values()),
        20000, "churn reads answered")
    await env.wait_cycles(50)
    early = [record for record in spared if record.done]
    if early:
        raise CheckError(f"{len(early)} reads answered while their request was held, first read "
                         f"{early[0].number} ID {early[0].id:#x} line {early[0].burst.line:#x}")
    held.clear()
    env.host.release(env.cycle)
    await env.drain(reads, 0)
    if env.model.slverr_reads != len(doomed):
        raise CheckError(f"{env.model.slverr_reads} reads got SLVERR, expected the {len(doomed)} waiters of "
                         f"failed requests")
    export("error_with_followup_held")


async def random_traffic(env, lines, count, write_rate=0.2):
    """Issue `count` random reads and writes; returns (reads, writes)."""
    rng = env.rng
    reads = writes = 0
    for _ in range(count):
        line = rng.choice(lines)
        if rng.random() < write_rate:
            address, data, size = random_write(rng, line)
            env.write(address, data, rng.randrange(16), size=size)
            writes += 1
        else:
            address, length, burst, size = random_read(rng, line)
            env.read(address, length, rng.randrange(16), burst, size)
            reads += 1
        if rng.random() < 0.3:
            await env.wait_cycles(rng.randint(1, 6))
    return reads, writes


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_down_in_traffic(dut):
    """The link goes down three times in random traffic with answers flowing. Bursts in flight may fail,
    reads taken while down fail, and every burst taken once the link is up again succeeds."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.host.delay = (5, 80)
    lines = [CPU_BASE_LINE + 0x9600 + index for index in range(24)]
    reads = writes = 0
    for _ in range(3):
        issued = await random_traffic(env, lines, rng.randint(40, 80))
        reads += issued[0]
        writes += issued[1]
        await env.wait_cycles(rng.randint(0, 30))
        await env.take_link_down()
        await env.wait_cycles(LINK_DOWN_QUIET)
        issued = await random_traffic(env, lines, rng.randint(5, 15))
        reads += issued[0]
        writes += issued[1]
        await env.wait_cycles(rng.randint(50, 200))
        await env.bring_up()
    await env.wait_for(lambda: env.ar_accepted == reads and env.aw_accepted == writes
                       and env.model.outstanding() == 0, 5000, "bursts of the last link-down answered")
    issued = await random_traffic(env, lines, 100)
    reads += issued[0]
    writes += issued[1]
    slverr = (env.model.slverr_reads, env.model.slverr_writes)
    await env.drain(reads, writes)
    if (env.model.slverr_reads, env.model.slverr_writes) != slverr:
        raise CheckError(f"{env.model.slverr_reads - slverr[0]} reads and {env.model.slverr_writes - slverr[1]} "
                         f"writes failed with the link up")
    if env.model.slverr_reads == 0:
        raise CheckError("no read failed at link down")
    export("link_down_in_traffic")


# A peer reset seen through a short PHY delay: the link is up again well inside the 16-cycle drain
BOUNCE_DOWN_CYCLES = 4
BOUNCE_STALE_IDS = 16
BOUNCE_STALE_READS = 64
BOUNCE_STREAM_READS = 1500
# 16 drain cycles and one cycle per MSHR for the walk, then two cycles per stale R beat, because the
# stream takes at least half of R
BOUNCE_SLVERR_BOUND = 16 + 256 + 2 * 2 * BOUNCE_STALE_READS


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_bounce_streaming(dut):
    """The link goes down and is up again four cycles later while full-line reads stream with m_req
    never empty. Every read whose request was lost gets SLVERR within a bound, and reads on the same
    IDs are served again while the stream goes on."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.host.hold_all = True
    reads = 0

    # stale reads, requests sent and answers held
    for index in range(BOUNCE_STALE_READS):
        env.read(line_address(CPU_BASE_LINE + 0xA000 + index), 128, index % BOUNCE_STALE_IDS)
        reads += 1
    await env.wait_for(lambda: env.ar_accepted == reads and len(env.host.log) == reads, 2000,
                       "stale reads sent")
    await env.take_link_down()
    down_cycle = env.cycle
    stale = [record for queue in env.model.reads.values() for record in queue]
    for record in stale:
        record.must_fail = True
    env.coverage.event("read_slverr_link_down")
    env.host.hold_all = False
    await env.bring_up(cycles=BOUNCE_DOWN_CYCLES)

    # Requests arrive faster than m_req takes them, so the REQ output is never empty
    env.req_ready_rate = 0.4
    stream_records = []
    stale_numbers = {record.number for record in stale}

    async def watch_stale_ids():
        seen = set()
        while True:
            for arid in range(BOUNCE_STALE_IDS):
                for record in env.model.reads.get(arid, ()):
                    if record.number not in stale_numbers and record.number not in seen:
                        seen.add(record.number)
                        stream_records.append(record)
            await RisingEdge(dut.clk)

    watcher = cocotb.start_soon(watch_stale_ids())

    stream_lines = [CPU_BASE_LINE + 0xA100 + index for index in range(512)]
    for index in range(BOUNCE_STREAM_READS):
        while reads - env.ar_accepted > 16:
            await env.wait_cycles(1)
        arid = rng.randrange(BOUNCE_STALE_IDS) if index % 8 == 0 else rng.randrange(BOUNCE_STALE_IDS, 1024)
        env.read(line_address(stream_lines[index % len(stream_lines)]), 128, arid)
        reads += 1
    stream_end = env.cycle
    watcher.cancel()

    late = [record for record in stale if not record.done]
    if late:
        raise CheckError(f"{len(late)} of {BOUNCE_STALE_READS} stale reads still open at cycle {stream_end}, "
                         f"{stream_end - down_cycle} cycles after link down, first read {late[0].number} "
                         f"ID {late[0].id:#x}")
    served = {record.id for record in stream_records if record.done}
    blocked = sorted(set(range(BOUNCE_STALE_IDS)) - served)
    if blocked:
        raise CheckError(f"no read taken after the link came back finished on IDs {blocked} "
                         f"by cycle {stream_end}")
    slow = [record for record in stale if record.done_cycle - down_cycle > BOUNCE_SLVERR_BOUND]
    if slow:
        raise CheckError(f"{len(slow)} stale reads got SLVERR more than {BOUNCE_SLVERR_BOUND} cycles after "
                         f"link down, the last at cycle {max(r.done_cycle for r in slow)} for link down at "
                         f"cycle {down_cycle}")
    env.req_ready_rate = 1.0
    slverr = env.model.slverr_reads
    await env.drain(reads, 0)
    if env.model.slverr_reads != slverr:
        raise CheckError(f"{env.model.slverr_reads - slverr} reads failed with the link up")
    export("link_bounce_streaming")


# The earliest return is the second cycle after link_down, because bring-up needs an INIT from the peer
RETURN_EARLIEST = 2
RETURN_IN_WALK = WALK_DELAY_CYCLES + 8
WALK_END = WALK_DELAY_CYCLES + MSHRS
STALE_LINES = 6
STALE_QUEUED_LINES = 2
STALE_OTHER_LINES = 6
STALE_CHURN_READS = 170


def sectors_requested(env, line, since):
    mask = 0
    for request in env.host.log:
        if request.line == line and request.cycle >= since:
            mask |= request.mask
    return mask


async def stale_line_round(env, base_line, first_id, link_return, reads):
    """One link down with reads of a few lines waiting on the link, then reads of those lines and of
    others offered as soon as the link is back. `link_return` counts cycles from link_down to
    link_up, or is None for a return once the walk is over. Returns the reads issued so far."""
    rng = env.rng
    ids = iter(range(first_id, first_id + 0x80))
    stale_lines = [base_line + 2 * index for index in range(STALE_LINES)]
    queued_lines = [base_line + 0x40 + index for index in range(STALE_QUEUED_LINES)]
    other_lines = [base_line + 0x80 + index for index in range(STALE_OTHER_LINES)]

    # two reads a line, requests sent and answers held
    round_start = len(env.host.log)
    env.host.hold_match = lambda request: request.line in stale_lines
    shapes = {}
    for line in stale_lines:
        first = rng.randrange(7)
        shapes[line] = sector_read(line, first, rng.randint(1, 8 - first))
        env.read(*shapes[line][:2], arid=next(ids), size=4)
        address, length, burst, size = random_read(rng, line)
        env.read(address, length, next(ids), burst, size)
        reads += 2
    await env.wait_for(lambda: env.ar_accepted == reads, 1000, "stale reads accepted")
    await env.wait_for(lambda: all(
        sectors_requested(env, line, 0) & record.burst.sector_mask() == record.burst.sector_mask()
        for line in stale_lines for record in env.model.open_reads.get(line, ())), 1000, "stale reads sent")

    # reads whose requests wait behind m_req
    env.req_ready_rate = 0.0
    sent_before = len(env.host.log)
    for line in queued_lines:
        address, length, burst, size = random_read(rng, line)
        env.read(address, length, next(ids), burst, size)
        reads += 1
    await env.wait_for(lambda: env.ar_accepted == reads, 1000, "queued reads accepted")
    await env.wait_cycles(12)
    if len(env.host.log) != sent_before:
        raise CheckError(f"{len(env.host.log) - sent_before} ReadSectors taken while m_req was not ready")
    stale = [record for queue in env.model.reads.values() for record in queue]
    if len(stale) != 2 * STALE_LINES + STALE_QUEUED_LINES:
        raise CheckError(f"{len(stale)} reads open before the link down, expected "
                         f"{2 * STALE_LINES + STALE_QUEUED_LINES}")
    tags = sorted({request.tag for request in env.host.log[round_start:] if request.line in stale_lines})

    await env.take_link_down()
    env.req_ready_rate = 1.0
    env.host.hold_match = None
    for record in stale:
        record.must_fail = True
    env.coverage.event("read_slverr_link_down")
    if link_return is None:
        await env.wait_for(lambda: all(record.done for record in stale), WALK_END + 200, "stale reads failed")
        while env.link_down_seen is None or env.cycle < env.link_down_seen + WALK_END + 20:
            await env.wait_cycles(1)
        await env.bring_up()
    else:
        await env.bring_up(cycles=link_return)
        gap = env.link_up_seen - env.link_down_seen
        if gap != link_return:
            raise CheckError(f"link_up rose {gap} cycles after link_down, the test meant {link_return}")
    up_cycle = env.link_up_seen

    # Reads of the stale lines go first, so that they reach the intake before the walk aborts the
    # MSHRs of those lines
    first_fresh = env.model.read_count + 1
    fresh_count = 0
    for line in stale_lines:
        env.read(*shapes[line][:2], arid=next(ids), size=4)
        env.read(line_address(line), 128, next(ids))
        fresh_count += 2
    for line in queued_lines + other_lines:
        address, length, burst, size = random_read(rng, line)
        env.read(address, length, next(ids), burst, size)
        fresh_count += 1
    # behind a stale read on its ID
    env.read(*sector_read(stale_lines[0], 0)[:2], arid=stale[0].id, size=4)
    fresh_count += 1
    reads += fresh_count
    await env.drain(reads, 0)

    failures = []
    for record in stale:
        if {resp for _, resp in record.beats} != {defs.RESP_SLVERR}:
            failures.append(f"stale read {record.number} line {record.burst.line:#x} answered "
                            f"{sorted({resp for _, resp in record.beats})}")
    fresh = [record for record in env.model.finished_reads if record.number >= first_fresh]
    if len(fresh) != fresh_count:
        failures.append(f"{len(fresh)} reads taken after the return finished, {fresh_count} were issued")
    for record in fresh:
        what = f"read {record.number} ID {record.id:#x} line {record.burst.line:#x}"
        if record.may_fail:
            failures.append(f"{what} taken at cycle {record.cycle}, before the link was seen up")
        if {resp for _, resp in record.beats} != {defs.RESP_OKAY}:
            failures.append(f"{what} answered {sorted({resp for _, resp in record.beats})}")
        needed = record.burst.sector_mask()
        if sectors_requested(env, record.burst.line, up_cycle) & needed != needed:
            failures.append(f"{what}: sectors {needed:#04x} not all requested after the return at cycle {up_cycle}")

    # the case itself: a read of each stale line taken before the walk reached its MSHR
    reached = sorted(env.stale_lines_read)
    if link_return is None and reached:
        failures.append(f"lines {[hex(line) for line in reached]} read before the walk was over")
    if link_return is not None and reached != stale_lines:
        missed = sorted(set(stale_lines) - set(reached))
        failures.append(f"lines {[hex(line) for line in missed]} had no read taken after the return "
                        f"before the walk reached their MSHR")
    env.log.info(f"link down at cycle {env.link_down_seen}, up at {up_cycle}, stale tags {tags}, "
                 f"{len(reached)} lines read after the return before the walk reached their MSHR")
    if failures:
        raise CheckError("; ".join(failures))
    return reads


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_return_stale_lines(dut):
    """Reads of lines whose MSHRs wait on the link at a link down get SLVERR, and reads of those lines
    and of others taken once the link is back get their data: with the link back in the second cycle,
    inside the walk and after it."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    reads = await stale_line_round(env, CPU_BASE_LINE + 0xB000, 0x000, RETURN_EARLIEST, 0)

    # Push the free list on, so that the walk reaches the next stale MSHRs well after the return
    for index in range(STALE_CHURN_READS):
        env.read(line_address(CPU_BASE_LINE + 0xB400 + index), 128, 0x380 + rng.randrange(64))
        reads += 1
    await env.drain(reads, 0)
    reads = await stale_line_round(env, CPU_BASE_LINE + 0xB800, 0x100, RETURN_IN_WALK, reads)
    reads = await stale_line_round(env, CPU_BASE_LINE + 0xBC00, 0x200, None, reads)
    export("link_return_stale_lines")


def cut_read_data_at_link_down(env):
    """Arms the ReadData channel so that the link goes down in the cycle the port takes the first
    beat of the next ReadData, and the rest of that packet is never offered. Returns a list that
    receives the cycle of the cut."""
    channel = env.dat
    offer = channel.drive
    cuts = []
    dropped = []

    def drive(rng, queue, hold):
        if cuts and not dropped:
            dropped.append(env.cycle)
            channel.clear()
        offer(rng, queue, hold)
        if cuts or not channel.offering or channel.beat or channel.current[0].opcode != defs.OP_READ_DATA:
            return
        cuts.append(env.cycle)
        env.dut.link_up.value = 0
        env.dut.link_down.value = 1
        env.link_up = 0
        env.link_up_changed = env.cycle
        env.model.link_disrupted()
        env.model.link_state = "down"
        env._writes_at_link_down()
        env.stale_reads = {}
        env.stale_lines_read = set()
        env.links.link_down()
        env.host.link_down()
        for records in env.model.reads.values():
            for record in records:
                record.must_fail = True

    channel.drive = drive
    return cuts


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_down_in_read_data(dut):
    """The link goes down in the cycle the port takes the first four-slot beat of a full-line
    ReadData: that read ends SLVERR, and the next full-line read returns its data."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.delay = (20, 20)
    cuts = cut_read_data_at_link_down(env)
    env.read(line_address(CPU_BASE_LINE + 0x9400), 128, 1, size=6)
    await env.wait_for(lambda: cuts, 2000, "the ReadData cut by the link down")
    await env.wait_cycles(4)
    await env.bring_up()
    await env.drain(1, 0)
    env.read(line_address(CPU_BASE_LINE + 0x9401), 128, 2, size=6)
    await env.drain(2, 0)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def one_edge_reset_in_walk(dut):
    """The link goes down with reads outstanding, and the port is held in reset for exactly one
    rising edge while the walk that follows is half way through the MSHRs. Traffic after the
    next bring-up completes."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.host.hold_all = True
    lines = [CPU_BASE_LINE + 0x9600 + index for index in range(24)]
    reads = 0
    for _ in range(48):
        address, length, burst, size = random_read(rng, rng.choice(lines))
        env.read(address, length, rng.randrange(16), burst, size)
        reads += 1
    await env.wait_for(lambda: env.ar_accepted == reads, 2000, "reads accepted")
    await env.wait_cycles(100)
    await env.take_link_down()
    for queue in env.model.reads.values():
        for record in queue:
            record.must_fail = True
    coalescer = dut.u_coalescer
    await env.wait_for(lambda: int(coalescer.walk_active_reg.value)
                       and int(coalescer.walk_index_reg.value) >= MSHRS // 2, 2000, "the walk half way")
    env.host.hold_all = False
    await env.reset(cycles=1)
    await env.bring_up()
    fresh = [CPU_BASE_LINE + 0x9680 + index for index in range(16)]
    reads, writes = await random_traffic(env, fresh, 80)
    await env.drain(reads, writes)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def one_edge_reset_aw_queued(dut):
    """A rejected write waits in the AW queue for its W beats, at an entry other than the first,
    when the port is held in reset for exactly one rising edge. Writes and reads after the next
    bring-up complete."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    reject_lines = [CPU_BASE_LINE + 0x9700, CPU_BASE_LINE + 0x9710]
    for line in reject_lines:
        env.host.forbidden_lines.update((line, line + 1))
    env.write(line_address(reject_lines[0]) + 100, bytes(rng.getrandbits(8) for _ in range(60)), 5, size=4)
    await env.drain(0, 1)
    env.axi_pauses(w=1.0)
    env.write(line_address(reject_lines[1]) + 80, bytes(rng.getrandbits(8) for _ in range(64)), 6, size=4)
    intake = dut.u_coalescer.u_intake
    await env.wait_for(lambda: int(intake.queue_count_reg.value) == 1 and int(intake.queue_head_reg.value) == 1,
                       1000, "the second rejected write queued at entry 1")
    await env.wait_cycles(10)
    env.axi_pauses()
    await env.reset(cycles=1)
    await env.bring_up()
    fresh = [CPU_BASE_LINE + 0x9780 + index for index in range(16)]
    reads, writes = await random_traffic(env, fresh, 60, write_rate=0.3)
    await env.drain(reads, writes)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def read_error_meets_data(dut):
    """ReadData and ReadError answers meet at the coalescer. A request and its follow-up on one tag get
    one of each, let go up to 8 cycles apart either way, and a stream of ReadData one a cycle carries
    ReadErrors of other MSHRs. Failed requests' reads get SLVERR, the others their data."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    env.set_granule(1)
    held = set()
    failing = {}
    env.host.hold_match = lambda request: request.line in held
    env.host.error_match = lambda request: failing.get(request.line) == request.mask
    reads = 0
    doomed = 0

    # one MSHR, its two requests answered at every offset
    for index, offset in enumerate(range(-8, 9)):
        line = CPU_BASE_LINE + 0xA000 + 2 * index
        held.add(line)
        records = []
        for sector in (0, 2):
            arid = 2 * index + sector // 2
            env.read(*sector_read(line, sector)[:2], arid=arid, size=4)
            reads += 1
            await env.wait_for(lambda: env.ar_accepted == reads, 1000, "read accepted")
            records.append(env.model.reads[arid][-1])
            await env.wait_for(lambda: sum(1 for request in env.host.held if request.line == line) == len(records),
                               1000, "request held")
        first, follow = [request for request in env.host.held if request.line == line]
        if first.tag != follow.tag or (first.mask, follow.mask) != (0x03, 0x0C):
            raise CheckError(f"line {line:#x}: requests {first.mask:#x} on tag {first.tag} and {follow.mask:#x} "
                             f"on tag {follow.tag}, expected 0x3 and 0xc on one tag")
        failed, answered = (first, follow) if index % 2 == 0 else (follow, first)
        failing[line] = failed.mask
        record = records[0] if failed is first else records[1]
        record.must_fail = True
        record.may_fail = True
        doomed += 1
        env.host.release_in_order(env.cycle + max(0, -offset), [answered])
        env.host.release_in_order(env.cycle + max(0, offset), [failed])
        await env.wait_for(lambda: all(record.done for record in records), 2000, "both reads answered")

    # ReadErrors inside a ReadData stream
    lines = [CPU_BASE_LINE + 0xA100 + index for index in range(40)]
    held.update(lines)
    for index, line in enumerate(lines):
        env.read(*sector_read(line, 0)[:2], arid=64 + index, size=4)
        reads += 1
    await env.wait_for(lambda: env.ar_accepted == reads and len(env.host.held) == len(lines), 2000,
                       "stream requests held")
    for index, line in enumerate(lines):
        if index % 5 == 2:
            failing[line] = 0x03
            record = env.model.reads[64 + index][-1]
            record.must_fail = True
            record.may_fail = True
            doomed += 1
    errors = [request for request in env.host.held if request.line in failing]
    answers = [request for request in env.host.held if request.line not in failing]
    env.host.release_in_order(env.cycle, answers)
    env.host.release_in_order(env.cycle + 3, errors, spacing=4)
    await env.drain(reads, 0)

    if env.model.slverr_reads != doomed:
        raise CheckError(f"{env.model.slverr_reads} reads got SLVERR, expected the {doomed} reads of failed requests")
    missed = [name for name in ("read_data_and_error_one_mshr", "read_error_in_data_stream")
              if not env.answer_meetings[name]]
    if missed:
        raise CheckError(f"case not reached: no {', '.join(missed)}")
    env.log.info("answer meetings: " + ", ".join(f"{name} {count}" for name, count in env.answer_meetings.items()))
    export("read_error_meets_data")
