"""GPU port: sustained R and B rates, alone and together, the statistics outputs, and rejected writes with late W data."""

import os
from collections import Counter, defaultdict, deque, namedtuple
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBurstType

from dv.model import defs
from dv.model.axi import Burst, granule_mask
from dv.model.flit import Header
from dv.model.memory import CheckError

from gpu_port_cover import export
from gpu_port_env import GpuPortEnv, WriteDataGate, value
from gpu_port_traffic import CPU_BASE_LINE, line_address, random_read, random_write, sector_read

TIMEOUT_US = 600
STARTUP_CYCLES = 300
READS = 600
# Beats left out at each end of the stream, for the start-up and the tail
EDGE_BEATS = 100
TARGET = 1.0
FLOOR = 0.98
HALF_READS = 1500
DAT_STALL_LIMIT = 4


def write_figures(lines):
    """Appends FIGURE lines to figures.txt beside the group's results."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    with open(folder / "figures.txt", "a") as figures:
        figures.writelines(line + "\n" for line in lines)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def r_throughput(dut):
    """Full-line reads of distinct lines keep R at one beat per cycle."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.delay = (10, 40)
    env.axi.read_if.r_channel.queue_occupancy_limit = 4 * READS
    for index in range(READS):
        env.read(line_address(CPU_BASE_LINE + 0xA000 + index), 128, index % 64, size=6)
    await env.drain(READS, 0, limit=40000)
    beats = env.r_beats
    if len(beats) != 2 * READS:
        raise CheckError(f"{len(beats)} R beats for {READS} full-line reads")
    window = beats[EDGE_BEATS:len(beats) - EDGE_BEATS]
    rate = (len(window) - 1) / (window[-1] - window[0])
    line = f"FIGURE r_beats_per_cycle {rate:.3f} target {TARGET}"
    env.log.info(line)
    write_figures([line])
    if rate < FLOOR:
        raise CheckError(f"R carried {rate:.3f} beats per cycle, below {FLOOR}")
    export("r_throughput")


def longest_run(cycles, first, last):
    """Longest run of consecutive cycles in `cycles` between first and last."""
    longest = run = 0
    previous = None
    for cycle in cycles:
        if cycle < first or cycle > last:
            continue
        run = run + 1 if previous == cycle - 1 else 1
        longest = max(longest, run)
        previous = cycle
    return longest


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def r_throughput_64b(dut):
    """64-byte reads of the lower half of successive lines, each answered as soon as the data
    channel is free, keep R at one beat per cycle."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    # Each answer is one data beat of sectors 0 to 3, queued the cycle after its request
    env.host.delay = (1, 1)
    env.axi.read_if.r_channel.queue_occupancy_limit = 4 * HALF_READS
    env.dat_stalls = []
    for index in range(HALF_READS):
        env.read(line_address(CPU_BASE_LINE + 0xC000 + index), 64, index % 64, size=6)
    await env.drain(HALF_READS, 0, limit=40000)
    if env.host.read_requests != HALF_READS or env.host.log[0].mask != 0x0F:
        raise CheckError(f"{env.host.read_requests} ReadSectors for {HALF_READS} reads of one half line each")
    beats = env.r_beats
    if len(beats) != HALF_READS:
        raise CheckError(f"{len(beats)} R beats for {HALF_READS} single-beat reads")
    window = beats[EDGE_BEATS:len(beats) - EDGE_BEATS]
    rate = (len(window) - 1) / (window[-1] - window[0])
    held = longest_run(env.dat_stalls, window[0], window[-1])
    stalled = sum(1 for cycle in env.dat_stalls if window[0] <= cycle <= window[-1])
    line = f"FIGURE r_beats_per_cycle_64b {rate:.3f} target {TARGET}"
    env.log.info(line)
    env.log.info(f"s_dat held back {stalled} cycles in the window, longest run {held}")
    write_figures([line])
    if rate < FLOOR:
        raise CheckError(f"R carried {rate:.3f} beats per cycle for 64-byte reads, below {FLOOR}")
    if held > DAT_STALL_LIMIT:
        raise CheckError(f"s_dat held back {held} cycles in a row, over {DAT_STALL_LIMIT}")
    export("r_throughput_64b")


SHARED_LINES = 200


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def r_throughput_shared(dut):
    """16-byte reads of every sector of successive lines on eight IDs, at a 128-byte granule, so each
    answer serves eight waiters: R keeps one beat per cycle."""
    env = GpuPortEnv(dut)
    await env.start()
    env.set_granule(3)
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.delay = (10, 40)
    total = SHARED_LINES * defs.SECTORS
    env.axi.read_if.r_channel.queue_occupancy_limit = 4 * total
    for index in range(SHARED_LINES):
        for sector in range(defs.SECTORS):
            env.read(*sector_read(CPU_BASE_LINE + 0xA800 + index, sector)[:2], arid=sector, size=4)
    await env.drain(total, 0, limit=40000)
    if env.host.read_requests != SHARED_LINES:
        raise CheckError(f"{env.host.read_requests} ReadSectors for {SHARED_LINES} lines at a 128-byte granule")
    beats = env.r_beats
    if len(beats) != total:
        raise CheckError(f"{len(beats)} R beats for {total} single-beat reads")
    window = beats[EDGE_BEATS:len(beats) - EDGE_BEATS]
    rate = (len(window) - 1) / (window[-1] - window[0])
    line = f"FIGURE r_beats_per_cycle_shared {rate:.3f} target {TARGET}"
    env.log.info(line)
    write_figures([line])
    if rate < FLOOR:
        idle, after = max((later - earlier, earlier) for earlier, later in zip(window, window[1:]))
        raise CheckError(f"R carried {rate:.3f} beats per cycle for reads sharing answers, below {FLOOR}; "
                         f"longest pause {idle} cycles after the beat at cycle {after}")
    export("r_throughput_shared")


SECTOR_ZERO_READS = 1500
# Answers taken by s_dat in the cycle after the previous one, of all but the edges
SECTOR_ZERO_PAIRS = 0.9


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sector_zero_back_to_back(dut):
    """16-byte reads of sector 0 of successive lines, each answered by a one-sector ReadData the cycle
    after its request, so s_dat takes answers for sector 0 of two lines in consecutive cycles, as the
    link port delivers a flit [H, s0, H, s0]. Every read returns its line's bytes and R keeps one beat
    per cycle."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.delay = (1, 1)
    env.axi.read_if.r_channel.queue_occupancy_limit = 4 * SECTOR_ZERO_READS
    env.dat_stalls = []
    answers = []

    async def watch_answers():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if value(dut.s_dat_valid) and value(dut.s_dat_ready):
                header = Header.decode(value(dut.s_dat_header))
                answers.append((env.cycle, header.mask, value(dut.s_dat_count)))

    watcher = cocotb.start_soon(watch_answers())
    for index in range(SECTOR_ZERO_READS):
        env.read(*sector_read(CPU_BASE_LINE + 0xE000 + index, 0)[:2], arid=index % 64, size=4)
    await env.drain(SECTOR_ZERO_READS, 0, limit=40000)
    watcher.kill()

    if env.host.read_requests != SECTOR_ZERO_READS or any(r.mask != 0x01 for r in env.host.log):
        raise CheckError(f"{env.host.read_requests} ReadSectors for {SECTOR_ZERO_READS} reads of sector 0, "
                         f"masks {sorted({hex(r.mask) for r in env.host.log})}")
    if len(answers) != SECTOR_ZERO_READS or any((mask, count) != (0x01, 1) for _, mask, count in answers):
        raise CheckError(f"{len(answers)} s_dat beats for {SECTOR_ZERO_READS} one-sector answers")
    beats = env.r_beats
    if len(beats) != SECTOR_ZERO_READS:
        raise CheckError(f"{len(beats)} R beats for {SECTOR_ZERO_READS} single-beat reads")

    # answers in consecutive cycles, and R over the same window
    window = beats[EDGE_BEATS:len(beats) - EDGE_BEATS]
    taken = [cycle for cycle, _, _ in answers[EDGE_BEATS:len(answers) - EDGE_BEATS]]
    pairs = sum(1 for earlier, later in zip(taken, taken[1:]) if later == earlier + 1)
    if pairs:
        env.coverage.event("sector_zero_back_to_back")
    rate = (len(window) - 1) / (window[-1] - window[0])
    held = longest_run(env.dat_stalls, window[0], window[-1])
    line = f"FIGURE r_beats_per_cycle_sector_zero {rate:.3f} target {TARGET}"
    env.log.info(line)
    env.log.info(f"{pairs} of {len(taken) - 1} answers taken the cycle after the one before, "
                 f"s_dat held back at most {held} cycles in a row")
    write_figures([line])
    if pairs < SECTOR_ZERO_PAIRS * (len(taken) - 1):
        raise CheckError(f"only {pairs} of {len(taken) - 1} sector-0 answers followed the one before in the next cycle")
    if rate < FLOOR:
        raise CheckError(f"R carried {rate:.3f} beats per cycle for sector-0 reads, below {FLOOR}")
    if held > DAT_STALL_LIMIT:
        raise CheckError(f"s_dat held back {held} cycles in a row, over {DAT_STALL_LIMIT}")
    export("sector_zero_back_to_back")


B_ROUNDS = 4
B_WRITES = 240
B_IDS = 4
# B handshakes left out at each end of every round
B_EDGE_BEATS = 24


class ResponseMonitor:
    """Cycles of B handshakes, of B ready low, and of WriteDone offers on s_rsp."""

    def __init__(self, env):
        self.env = env
        self.b_beats = []
        self.b_held = []
        self.rsp_taken = []
        self.rsp_held = []
        self.rsp_idle = []

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.cycle
            if value(dut.s_axi_bvalid) and value(dut.s_axi_bready):
                self.b_beats.append(cycle)
            if not value(dut.s_axi_bready):
                self.b_held.append(cycle)
            if not value(dut.s_rsp_valid):
                self.rsp_idle.append(cycle)
            elif value(dut.s_rsp_ready):
                self.rsp_taken.append(cycle)
            else:
                self.rsp_held.append(cycle)


def between(cycles, first, last):
    return sum(1 for cycle in cycles if first <= cycle <= last)


def partial_write(rng, line):
    """A write of part of a line, at least one touched sector not whole."""
    while True:
        address, data, size = random_write(rng, line)
        if address % defs.SECTOR_BYTES or len(data) % defs.SECTOR_BYTES:
            return address, data, size


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def b_throughput(dut):
    """Rounds of 240 full-line and partial writes on four IDs, their WriteDones held until every
    WriteSectors has gone out and then offered one per cycle in AW order: B keeps one beat per cycle."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.axi.write_if.b_channel.queue_occupancy_limit = 4 * B_WRITES
    monitor = ResponseMonitor(env)
    cocotb.start_soon(monitor.run())
    writes = partial = 0
    beats = cycles = 0
    longest = (0, 0)
    for round_index in range(B_ROUNDS):

        # writes in, every WriteDone held
        env.host.hold_writes = True
        env.host.delay = (1, 1)
        sent_before = env.host.write_requests
        for index in range(B_WRITES):
            line = CPU_BASE_LINE + 0xF000 + B_WRITES * round_index + index
            awid = rng.randrange(B_IDS)
            if index % 2:
                address, data, size = partial_write(rng, line)
                partial += 1
            else:
                address, data, size = line_address(line), bytes(rng.getrandbits(8) for _ in range(128)), 6
            env.write(address, data, awid, size=size)
        writes += B_WRITES
        await env.wait_for(lambda: env.aw_accepted == writes and len(env.host.held) == B_WRITES
                           and env.host.write_requests - sent_before == B_WRITES, 20000,
                           f"round {round_index}: every WriteSectors sent")

        # WriteDones released, all due in the next cycle
        released = env.cycle
        env.host.hold_writes = False
        env.host.release(released)
        await env.drain(0, writes)
        round_beats = [cycle for cycle in monitor.b_beats if cycle > released]
        if len(round_beats) != B_WRITES:
            raise CheckError(f"round {round_index}: {len(round_beats)} B for {B_WRITES} writes")
        taken = [cycle for cycle in monitor.rsp_taken if cycle > released]
        first_offer, last_take = taken[0], taken[-1]
        idle = between(monitor.rsp_idle, first_offer, last_take)
        held = between(monitor.rsp_held, released, last_take)
        window = round_beats[B_EDGE_BEATS:len(round_beats) - B_EDGE_BEATS]
        b_low = between(monitor.b_held, window[0], window[-1])

        # The window must see WriteDones offered in every cycle and B ready high throughout
        if idle or b_low:
            raise CheckError(f"round {round_index}: the testbench left s_rsp idle {idle} cycles between WriteDones "
                             f"or B ready low {b_low} cycles in the window, so it measures the stimulus")
        beats += len(window) - 1
        cycles += window[-1] - window[0]
        pause = max((later - earlier, earlier) for earlier, later in zip(window, window[1:]))
        longest = max(longest, pause)
        env.log.info(f"round {round_index}: {B_WRITES} WriteDones taken over {last_take - first_offer + 1} cycles "
                     f"(s_rsp_ready low {held} cycles), first B {round_beats[0] - released} cycles after the release, "
                     f"B {len(window) - 1} beats over {window[-1] - window[0]} cycles in the window")

    rate = beats / cycles
    line = f"FIGURE b_beats_per_cycle {rate:.3f} target {TARGET}"
    env.log.info(line)
    env.log.info(f"{writes} writes, {partial} of them partial, on IDs 0 to {B_IDS - 1}")
    write_figures([line])
    if rate < FLOOR:
        raise CheckError(f"B carried {rate:.3f} beats per cycle with WriteDones offered every cycle, below {FLOOR}; "
                         f"longest pause {longest[0]} cycles after the B at cycle {longest[1]}")
    export("b_throughput")


RB_WRITES = 128
RB_IDS = 8
# R beats seen before the WriteDones are released, so the read stream is steady
RB_LEAD_BEATS = 300
# suffix, read length, reads in the stream, reads of each line (one ID each)
RB_SHAPES = (("_64b", 64, 1500, 1), ("", 128, 800, 1),
             ("_64b_four_per_line", 64, 4000, 4), ("_four_per_line", 128, 1600, 4))
# Cycles of the B burst in which R may have had no work before the case counts as not reached
RB_R_IDLE_LIMIT = 4


@dataclass
class StreamRead:
    arid: int
    line: int
    beats: int
    answered: bool = False


CycleWork = namedtuple("CycleWork", "cycle r_work b_work r_beat b_beat ready")


class StreamWork:
    """Per cycle: whether R and B had work waiting at the clock edge, and what they carried in it.

    R has work when the oldest open read of some ID had its answer offered on s_dat in an earlier
    cycle and still owes R beats. B has work while a released WriteDone has no B yet.
    """

    def __init__(self, env):
        self.env = env
        self.reads = defaultdict(deque)
        self.by_line = defaultdict(list)
        self.heads_answered = 0
        self.b_owed = 0
        self.recording = False
        self.cycles = []

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            r_beat = bool(value(dut.s_axi_rvalid) and value(dut.s_axi_rready))
            b_beat = bool(value(dut.s_axi_bvalid) and value(dut.s_axi_bready))
            if self.recording:
                ready = bool(value(dut.s_axi_rready) and value(dut.s_axi_bready))
                self.cycles.append(CycleWork(self.env.cycle, self.heads_answered > 0, self.b_owed > 0,
                                             r_beat, b_beat, ready))

            # reads taken
            if value(dut.s_axi_arvalid) and value(dut.s_axi_arready):
                burst = Burst(value(dut.s_axi_araddr), value(dut.s_axi_arlen), value(dut.s_axi_arsize),
                              value(dut.s_axi_arburst))
                read = StreamRead(value(dut.s_axi_arid), burst.line, burst.beats)
                self.reads[read.arid].append(read)
                self.by_line[read.line].append(read)

            # answers offered
            if value(dut.s_dat_valid):
                for read in self.by_line.get(Header.decode(value(dut.s_dat_header)).line, ()):
                    if not read.answered:
                        read.answered = True
                        if self.reads[read.arid][0] is read:
                            self.heads_answered += 1

            # beats given
            if r_beat:
                queue = self.reads[value(dut.s_axi_rid)]
                head = queue[0]
                head.beats -= 1
                if not head.beats:
                    queue.popleft()
                    self.by_line[head.line].remove(head)
                    if not self.by_line[head.line]:
                        del self.by_line[head.line]
                    self.heads_answered -= int(head.answered)
                    if queue and queue[0].answered:
                        self.heads_answered += 1
            if b_beat:
                self.b_owed -= 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def r_and_b_throughput(dut):
    """128 writes with their WriteDones held, then a stream of reads taken as fast as the port allows,
    answered the cycle after each request; the WriteDones are released at once mid-stream. While both
    have work, R and B each keep one beat per cycle. Runs with 64-byte and full-line reads of successive
    lines on eight IDs, and with each line read four times on IDs 0 to 3, so that one answer offers R
    four bursts at once."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.host.delay = (1, 1)
    env.axi.write_if.b_channel.queue_occupancy_limit = 4 * RB_WRITES
    work = StreamWork(env)
    cocotb.start_soon(work.run())
    monitor = ResponseMonitor(env)
    cocotb.start_soon(monitor.run())
    reads = writes = 0
    figures = []
    failures = []
    for shape, (suffix, length, stream, per_line) in enumerate(RB_SHAPES):
        what = f"{length}-byte reads, {per_line} of each line"

        # writes in, every WriteDone held
        env.host.hold_writes = True
        sent_before = env.host.write_requests
        for index in range(RB_WRITES):
            line = CPU_BASE_LINE + 0x10000 + 0x1000 * shape + index
            awid = rng.randrange(B_IDS)
            if index % 2:
                address, data, size = partial_write(rng, line)
            else:
                address, data, size = line_address(line), bytes(rng.getrandbits(8) for _ in range(128)), 6
            env.write(address, data, awid, size=size)
        writes += RB_WRITES
        await env.wait_for(lambda: env.aw_accepted == writes and len(env.host.held) == RB_WRITES
                           and env.host.write_requests - sent_before == RB_WRITES, 20000,
                           f"{what}: every WriteSectors sent")

        # read stream, then the WriteDones released under it
        env.axi.read_if.r_channel.queue_occupancy_limit = 4 * stream * (length // 64)
        beats_before = len(env.r_beats)
        for index in range(stream):
            line = CPU_BASE_LINE + 0x18000 + 0x1000 * shape + index // per_line
            arid = index % per_line if per_line > 1 else index % RB_IDS
            env.read(line_address(line), length, arid, size=6)
        reads += stream
        await env.wait_for(lambda: len(env.r_beats) - beats_before >= RB_LEAD_BEATS, 20000,
                           f"{what}: {RB_LEAD_BEATS} R beats of the stream")
        work.cycles = []
        work.recording = True
        work.b_owed = RB_WRITES
        env.host.hold_writes = False
        env.host.release(env.cycle)
        released = env.cycle
        await env.wait_for(lambda: work.b_owed == 0, 20000, f"{what}: every B of the batch")
        work.recording = False
        await env.drain(reads, writes, limit=40000)

        # window: from the batch's first B, every cycle in which both had work
        first_b = next(record.cycle for record in work.cycles if record.b_beat)
        span = [record for record in work.cycles if record.cycle >= first_b and record.b_work]
        window = [record for record in span if record.r_work]
        # B still owed once the stream is over counts as B waiting, not as a thin stream
        stream_end = max((record.cycle for record in work.cycles if record.r_work), default=0)
        tail = sum(1 for record in span if record.cycle > stream_end)
        r_idle = len(span) - len(window) - tail
        if not window or r_idle > RB_R_IDLE_LIMIT:
            raise CheckError(f"case not reached: {what}: R had no work waiting in {r_idle} of the {len(span)} cycles "
                             f"of the B burst, over {RB_R_IDLE_LIMIT}")
        taken = [cycle for cycle in monitor.rsp_taken if cycle > released]
        rsp_idle = between(monitor.rsp_idle, taken[0], taken[-1])
        if len(taken) != RB_WRITES or rsp_idle:
            raise CheckError(f"{what}: the testbench left s_rsp idle {rsp_idle} cycles between the {len(taken)} "
                             f"WriteDones of the batch, so it measures the stimulus")
        held = sum(1 for record in window if not record.ready)
        if held:
            raise CheckError(f"{what}: R or B ready low in {held} window cycles, so the figures measure the master")
        r_rate = sum(record.r_beat for record in window) / len(window)
        b_rate = sum(record.b_beat for record in window) / len(window)
        env.log.info(f"{what}: {RB_WRITES} WriteDones taken over {taken[-1] - taken[0] + 1} cycles, "
                     f"first B {first_b - released} cycles after the release, B owed over {len(span)} "
                     f"cycles from it ({tail} after the stream ended), R without work in {r_idle} of them, "
                     f"window {len(window)} cycles ({window[0].cycle} to {window[-1].cycle})")
        for name, rate in ((f"r_beats_per_cycle_with_b{suffix}", r_rate), (f"b_beats_per_cycle_with_r{suffix}", b_rate)):
            figures.append(f"FIGURE {name} {rate:.3f} target {TARGET}")
            if rate < FLOOR:
                failures.append(f"{name} {rate:.3f} over a {len(window)}-cycle window, below {FLOOR}")

    for line in figures:
        env.log.info(line)
    write_figures(figures)
    if failures:
        raise CheckError("R and B below one beat per cycle while both had work: " + "; ".join(failures))
    export("r_and_b_throughput")


BOUND_WRITES = 32
BOUND_FIRST_ID = 600
BOUND_LINES = 1500
BOUND_READS_PER_LINE = 4
BOUND_CYCLES = 64


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def b_bounded_under_reads(dut):
    """32 full-line writes on IDs 600 to 631 with their WriteDones held, then 64-byte reads of 1,500
    lines, each line read four times on IDs 0 to 3, so every answer offers R four beats; the WriteDones
    are released together once R is busy. Every B must follow its WriteDone within 64 cycles while R
    keeps running.

    The bound comes from the requirements' R and B channels at one beat per cycle each: B does not share
    its channel with R, so 32 WriteDones taken one a cycle owe their last B about 32 cycles after the
    release, and 64 cycles from its own WriteDone leaves room for the port's latency."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.host.delay = (1, 1)
    env.axi.write_if.b_channel.queue_occupancy_limit = 4 * BOUND_WRITES
    reads = BOUND_LINES * BOUND_READS_PER_LINE
    env.axi.read_if.r_channel.queue_occupancy_limit = 4 * reads

    # writes in, every WriteDone held
    env.host.hold_writes = True
    for index in range(BOUND_WRITES):
        data = bytes(rng.getrandbits(8) for _ in range(defs.LINE_BYTES))
        env.write(line_address(CPU_BASE_LINE + 0x20000 + index), data, BOUND_FIRST_ID + index, size=6)
    await env.wait_for(lambda: env.aw_accepted == BOUND_WRITES and len(env.host.held) == BOUND_WRITES,
                       20000, "every WriteSectors sent")
    write_ids = {tag: record.id for tag, record in env.writes_on_link.items()}

    done_taken = {}
    b_given = {}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if value(dut.s_rsp_valid) and value(dut.s_rsp_ready):
                header = Header.decode(value(dut.s_rsp_header))
                if header.opcode == defs.OP_WRITE_DONE and header.tag in write_ids:
                    done_taken[write_ids[header.tag]] = env.cycle
            if value(dut.s_axi_bvalid) and value(dut.s_axi_bready):
                b_given[value(dut.s_axi_bid)] = env.cycle

    watcher = cocotb.start_soon(watch())

    # read stream, then the WriteDones released under it
    for index in range(reads):
        line = CPU_BASE_LINE + 0x21000 + index // BOUND_READS_PER_LINE
        env.read(line_address(line), 64, index % BOUND_READS_PER_LINE, size=6)
    await env.wait_for(lambda: len(env.r_beats) >= RB_LEAD_BEATS, 20000, f"{RB_LEAD_BEATS} R beats of the stream")
    env.host.hold_writes = False
    env.host.release(env.cycle)
    released = env.cycle
    await env.drain(reads, BOUND_WRITES, limit=60000)
    watcher.kill()

    if len(done_taken) != BOUND_WRITES or len(b_given) != BOUND_WRITES:
        raise CheckError(f"{len(done_taken)} WriteDones taken and {len(b_given)} B seen for {BOUND_WRITES} writes")
    r_end = env.r_beats[-1]
    latest = max(done_taken.values()) + BOUND_CYCLES
    if r_end <= latest:
        raise CheckError(f"case not reached: the read stream ended at cycle {r_end}, before the last B was due "
                         f"at cycle {latest}")
    late = []
    for awid in sorted(done_taken, key=lambda awid: b_given[awid] - done_taken[awid], reverse=True):
        wait = b_given[awid] - done_taken[awid]
        if wait <= BOUND_CYCLES:
            break
        beats = between(env.r_beats, done_taken[awid], b_given[awid])
        late.append(f"ID {awid}: WriteDone taken at cycle {done_taken[awid]}, B at cycle {b_given[awid]}, "
                    f"{wait} cycles, R carried {beats} beats meanwhile")
    last_b = max(b_given.values())
    waits = sorted(b_given[awid] - done_taken[awid] for awid in done_taken)
    env.log.info(f"WriteDones released at cycle {released}, taken from cycle {min(done_taken.values())} to "
                 f"{max(done_taken.values())}, last B at cycle {last_b}, read stream ended at cycle {r_end}; "
                 f"B waits from {waits[0]} to {waits[-1]} cycles, median {waits[len(waits) // 2]}")
    if late:
        raise CheckError(f"{len(late)} of {BOUND_WRITES} B came over {BOUND_CYCLES} cycles after their WriteDone "
                         f"while R was busy: " + "; ".join(late[:4]))
    export("b_bounded_under_reads")


@dataclass(frozen=True)
class WaitStream:
    length: int
    per_line: int
    ids: int
    writes: int
    together: bool

    @property
    def name(self):
        reads = "four_per_line" if self.per_line > 1 else ("one_id" if self.ids == 1 else "many_ids")
        release = f"{self.writes}_at_once" if self.together else "one_at_a_time"
        return f"{self.length}b_{reads}_{release}"

    def describe(self):
        if self.per_line > 1:
            reads = f"{self.length}-byte reads, {self.per_line} of each line on IDs 0 to {self.ids - 1}"
        elif self.ids == 1:
            reads = f"{self.length}-byte reads on ID 0"
        else:
            reads = f"{self.length}-byte reads on IDs 0 to {self.ids - 1}"
        release = f"{self.writes} WriteDones at once" if self.together else f"{self.writes} WriteDones one at a time"
        return f"{reads}, {release}"

    def read(self, index, base):
        line = base + index // self.per_line
        arid = index % self.ids
        if self.length == defs.SECTOR_BYTES:
            return line_address(line) + defs.SECTOR_BYTES * (line % defs.SECTORS), arid, 4
        if self.length == 64:
            return line_address(line) + 64 * (line % 2), arid, 6
        return line_address(line), arid, 6


WAIT_STREAMS = tuple(WaitStream(length, per_line, ids, writes, together)
                     for length in (16, 64, 128)
                     for per_line, ids in ((1, 1), (1, 64), (4, 4))
                     for writes, together in ((32, True), (128, True), (128, False)))
WAIT_BOUND = 64
WAIT_FIRST_ID = 600
WAIT_LEAD_BEATS = 200
# Reads kept offered ahead of the intake, so R never runs dry while B is owed
WAIT_READS_AHEAD = 96
WAIT_TAIL_CYCLES = 100
# The stream stops this long after the release even if a B is still owed
WAIT_STREAM_LIMIT = 4000
WAIT_RELEASE_GAP = (4, 16)
WAIT_WINDOW_LINES = 0x4000


async def unbounded_env(dut, delay):
    """The port out of reset with answers `delay` cycles after each request, and the R and B queues of
    the master model unbounded, so that no figure measures the testbench."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.delay = delay
    env.axi.write_if.b_channel.queue_occupancy_limit = 1 << 16
    env.axi.read_if.r_channel.queue_occupancy_limit = 1 << 16
    return env


class WriteDoneWatch:
    """Per write ID of the present batch: the first cycle its WriteDone is offered on s_rsp, the cycle it
    is taken and the cycle of its B, with every cycle in which B ready is low. A B counts only for an ID
    in ids, when ids is given.

    With follow set, the watch also takes every write as its WriteSectors goes out, for traffic with
    several writes of one ID open: the WriteDone's first offer and its handshake by write number, and
    the B cycles of each ID in order, which pair with that ID's writes in AW order."""

    def __init__(self, env, ids=None, follow=False):
        self.env = env
        self.ids = ids
        self.write_ids = {}
        self.offered = {}
        self.taken = {}
        self.given = {}
        self.b_low = []
        self.follow = follow
        self.records = {}
        self.done_offered = {}
        self.done_taken = {}
        self.b_cycles = defaultdict(list)

    def start_batch(self):
        """Forgets the last batch and takes the WriteSectors on the link as the new one."""
        self.offered.clear()
        self.taken.clear()
        self.given.clear()
        self.write_ids.clear()
        self.write_ids.update({tag: record.id for tag, record in self.env.writes_on_link.items()})

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.cycle
            # The testbench forgets a write once its WriteDone is taken, so the copy is taken a cycle
            # ahead. A WriteDone offered in the cycle after its WriteSectors can therefore be missed.
            if self.follow:
                self.records.update(self.env.writes_on_link)
            if value(dut.s_rsp_valid):
                header = Header.decode(value(dut.s_rsp_header))
                awid = self.write_ids.get(header.tag) if header.opcode == defs.OP_WRITE_DONE else None
                if awid is not None:
                    self.offered.setdefault(awid, cycle)
                    if value(dut.s_rsp_ready):
                        self.taken[awid] = cycle
                        del self.write_ids[header.tag]
                record = self.records.get(header.tag) if header.opcode == defs.OP_WRITE_DONE else None
                if record is not None:
                    self.done_offered.setdefault(record.number, cycle)
                    if value(dut.s_rsp_ready):
                        self.done_taken[record.number] = cycle
                        del self.records[header.tag]
            if value(dut.s_axi_bvalid) and value(dut.s_axi_bready):
                if self.ids is None or value(dut.s_axi_bid) in self.ids:
                    self.given[value(dut.s_axi_bid)] = cycle
                if self.follow:
                    self.b_cycles[value(dut.s_axi_bid)].append(cycle)
            if not value(dut.s_axi_bready):
                self.b_low.append(cycle)


def longest_gap(offers, answers, first, last):
    """Longest run of cycles from first to last in which a B was owed and none was given, and its start."""
    offers = Counter(offers)
    answers = Counter(answers)
    owed = run = 0
    longest = (0, None)
    for cycle in range(first, last + 1):
        owed += offers[cycle]
        if answers[cycle]:
            owed -= answers[cycle]
            run = 0
        elif owed:
            run += 1
            longest = max(longest, (run, cycle - run + 1))
    return longest


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def b_wait_under_streams(dut):
    """Longest B wait under 27 read streams run one after another: 16-, 64- and full-line reads on ID 0,
    on IDs 0 to 63, and four of each line on IDs 0 to 3, each with 32 and with 128 WriteDones released
    at once and with 128 released one at a time, 4 to 16 cycles apart. The WriteDones belong to full-line
    writes on IDs from 600, sent before the stream starts. Reads are offered as fast as the intake takes
    them and answered the cycle after their request, so R stays busy until the last B. A B waits from the
    first cycle its WriteDone is offered on s_rsp to its handshake, with B ready held high. Every B must
    come within 64 cycles, none may be lost, and every read must return its data in per-ID order.

    The specification promises only that a read stream never holds a B back for long, and the
    architecture gives no bound in cycles for the path from the WriteDone. The 64 cycles are therefore
    the budget that the README gives for the longest B wait."""
    env = await unbounded_env(dut, (1, 1))
    rng = env.rng
    watch = WriteDoneWatch(env)
    offered, taken, given, b_low = watch.offered, watch.taken, watch.given, watch.b_low
    cocotb.start_soon(watch.run())
    reads = writes = 0
    figures = []
    failures = []
    for index, stream in enumerate(WAIT_STREAMS):
        what = stream.describe()
        window = CPU_BASE_LINE + 0x30000 + WAIT_WINDOW_LINES * index
        ids = range(WAIT_FIRST_ID, WAIT_FIRST_ID + stream.writes)

        # writes in, every WriteDone held
        env.host.hold_writes = True
        sent_before = env.host.write_requests
        for number, awid in enumerate(ids):
            data = bytes(rng.getrandbits(8) for _ in range(defs.LINE_BYTES))
            env.write(line_address(window + WAIT_WINDOW_LINES - stream.writes + number), data, awid, size=6)
        writes += stream.writes
        await env.wait_for(lambda: env.aw_accepted == writes and len(env.host.held) == stream.writes
                           and env.host.write_requests - sent_before == stream.writes, 20000,
                           f"{what}: every WriteSectors sent")
        watch.start_batch()

        # read stream, kept ahead of the intake until the last B
        beats_before = len(env.r_beats)
        running = [True]

        async def feed(stream, first, window):
            nonlocal reads
            while running[0]:
                while reads - env.ar_accepted < WAIT_READS_AHEAD:
                    address, arid, size = stream.read(reads - first, window)
                    env.read(address, stream.length, arid, size=size)
                    reads += 1
                await RisingEdge(dut.clk)

        feeder = cocotb.start_soon(feed(stream, reads, window))
        await env.wait_for(lambda: len(env.r_beats) - beats_before >= WAIT_LEAD_BEATS, 20000,
                           f"{what}: {WAIT_LEAD_BEATS} R beats of the stream")

        # WriteDones released
        released = env.cycle
        if stream.together:
            env.host.release(released)
        else:
            for request in list(env.host.held):
                env.host.release(env.cycle, lambda held, request=request: held is request)
                await env.wait_cycles(rng.randint(*WAIT_RELEASE_GAP))
        env.host.hold_writes = False
        while len(given) < stream.writes and env.cycle - released < WAIT_STREAM_LIMIT:
            await env.wait_cycles(1)
        await env.wait_cycles(WAIT_TAIL_CYCLES)
        running[0] = False
        await feeder
        r_end = env.r_beats[-1]
        await env.wait_for(lambda: len(given) == stream.writes, 5000,
                           f"{what}: B for IDs {sorted(set(ids) - set(given))[:8]} after the stream")
        await env.drain(reads, writes, limit=40000)

        # every WriteDone offered, taken and answered
        if set(offered) != set(ids) or set(taken) != set(ids) or set(given) != set(ids):
            raise CheckError(f"{what}: {len(offered)} WriteDones offered, {len(taken)} taken and {len(given)} B "
                             f"for {stream.writes} writes")
        first_offer = min(offered.values())
        last_offer = max(offered.values())
        last_b = max(given.values())
        if r_end <= last_offer + WAIT_BOUND:
            raise CheckError(f"case not reached: {what}: the stream ended at cycle {r_end}, before the last B "
                             f"was due at cycle {last_offer + WAIT_BOUND}")
        low = between(b_low, first_offer, last_b)
        if low:
            raise CheckError(f"{what}: B ready low in {low} cycles while B was owed, so the waits measure the master")
        busy_end = min(last_b, r_end)
        span_beats = [cycle for cycle in env.r_beats[beats_before:] if first_offer <= cycle <= busy_end]
        edges = [first_offer] + span_beats + [busy_end]
        r_pause = max(later - earlier for earlier, later in zip(edges, edges[1:]))
        if r_pause > WAIT_BOUND:
            raise CheckError(f"case not reached: {what}: R gave no beat for {r_pause} cycles while B was owed")

        # waits
        waits = {awid: given[awid] - offered[awid] for awid in ids}
        worst = max(ids, key=lambda awid: waits[awid])
        median = sorted(waits.values())[len(waits) // 2]
        worst_taken = max(given[awid] - taken[awid] for awid in ids)
        gap, _ = longest_gap(offered.values(), given.values(), first_offer, last_b)
        r_rate = len(span_beats) / (busy_end - first_offer + 1)
        env.log.info(f"{what}: released at cycle {released}, WriteDones offered from {first_offer} to "
                     f"{last_offer}, last B at {last_b}, stream ended at {r_end}; longest B wait {waits[worst]} "
                     f"cycles (ID {worst}, median {median}), {worst_taken} from the WriteDone's handshake; "
                     f"longest run without a B while one was owed {gap} cycles; R {r_rate:.3f} beats a cycle "
                     f"until the last B")
        figures.append(f"FIGURE b_wait_longest_{stream.name} {waits[worst]} target {WAIT_BOUND}")
        late = sum(1 for awid in ids if waits[awid] > WAIT_BOUND)
        if late:
            beats = between(env.r_beats, offered[worst], given[worst])
            failures.append(f"{what}: {late} of {stream.writes} B over {WAIT_BOUND} cycles, longest ID "
                            f"{worst} offered at cycle {offered[worst]} and answered at {given[worst]} "
                            f"({waits[worst]} cycles, {beats} R beats meanwhile)")

    for line in figures:
        env.log.info(line)
    write_figures(figures)
    model = env.model
    if model.slverr_reads or model.slverr_writes or model.reads_done != reads or model.writes_done != writes:
        raise CheckError(f"{model.reads_done} of {reads} reads and {model.writes_done} of {writes} writes done, "
                         f"{model.slverr_reads} and {model.slverr_writes} with SLVERR")
    if failures:
        raise CheckError(f"{len(failures)} of {len(WAIT_STREAMS)} streams held a B back: " + "; ".join(failures))
    export("b_wait_under_streams")


ERROR_WRITES = 32
ERROR_FIRST_ID = 600
ERROR_READS = 200
# name and ReadErrors among the 200 answers, each shape with writes and reads of its own
ERROR_SHAPES = (("19_errors", 19), ("2_errors", 2), ("60_errors", 60))
ERROR_BASE_LINE = CPU_BASE_LINE + 0xC0000
ERROR_SHAPE_LINES = 0x1000
ERROR_WRITE_OFFSET = 0x800
ERROR_LEAD_CYCLES = 4


def error_positions(count):
    """Reads answered by ReadError: the second and fourth, then the rest spread over the others."""
    positions = [1, 3][:count]
    if count > 2:
        step = (ERROR_READS - 4) / (count - 2)
        positions += [4 + int(step * index) for index in range(count - 2)]
    return positions


class AnswerWatch:
    """Per line, the cycle its read's answer is taken on s_dat or as a ReadError on s_rsp; per ID, the
    cycle of its last R beat; and the cycles with s_dat idle or R ready low."""

    def __init__(self, env):
        self.env = env
        self.answered = {}
        self.given = {}
        self.dat_idle = []
        self.r_low = []

    def clear(self):
        self.answered.clear()
        self.given.clear()

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.cycle
            if not value(dut.s_dat_valid):
                self.dat_idle.append(cycle)
            elif value(dut.s_dat_ready) and value(dut.s_dat_last):
                self.answered[Header.decode(value(dut.s_dat_header)).line] = cycle
            if value(dut.s_rsp_valid) and value(dut.s_rsp_ready):
                header = Header.decode(value(dut.s_rsp_header))
                if header.opcode == defs.OP_READ_ERROR:
                    self.answered[header.line] = cycle
            if value(dut.s_axi_rvalid) and value(dut.s_axi_rready) and value(dut.s_axi_rlast):
                self.given[value(dut.s_axi_rid)] = cycle
            if not value(dut.s_axi_rready):
                self.r_low.append(cycle)


def busy_rate(starts, ends):
    """Beats per cycle from the first end to the last, counting only the cycles in which some job started
    in an earlier cycle has not ended yet. Each job ends with one beat, in a cycle after its start."""
    first, last = min(ends), max(ends)
    started = Counter(starts)
    ended = Counter(ends)
    owed = sum(1 for cycle in starts if cycle < first)
    busy = beats = 0
    for cycle in range(first, last + 1):
        if owed:
            busy += 1
            beats += ended[cycle]
        owed += started[cycle] - ended[cycle]
    return beats / busy, busy


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def b_wait_behind_read_errors(dut):
    """32 full-line writes (two 64-byte beats) on IDs 600 to 631 to 32 lines, their WriteDones held, then
    200 16-byte reads (ARSIZE 4, ARLEN 0) of 200 other lines on IDs 0 to 199, one AR a cycle, their
    answers held. The 200 answers are then released together: the ReadData on s_dat back to back, one
    sector each, and the ReadErrors on s_rsp in read order. Four cycles later the 32 WriteDones join s_rsp
    behind the ReadErrors. Nothing else runs, so the answers are the only traffic ahead of the WriteDones.
    Shapes of 19, 2 and 60 ReadErrors among the 200 answers, with the first two ReadErrors close together
    under the run of ReadData.

    A B waits from the earliest cycle its WriteDone could be offered with s_rsp taken one a cycle from
    when the WriteDone joined s_rsp, which is where b_wait_under_streams starts counting when nothing
    holds s_rsp. Every B must come within 64 cycles (the budget of b_wait_under_streams), R and B must
    each carry one beat a cycle while they have work, and every read must return its data with OKAY, or
    SLVERR where its answer was a ReadError."""
    env = await unbounded_env(dut, (1, 1))
    rng = env.rng
    ids = range(ERROR_FIRST_ID, ERROR_FIRST_ID + ERROR_WRITES)
    watch = WriteDoneWatch(env, ids)
    offered, taken, given = watch.offered, watch.taken, watch.given
    cocotb.start_soon(watch.run())
    monitor = ResponseMonitor(env)
    cocotb.start_soon(monitor.run())
    answers = AnswerWatch(env)
    cocotb.start_soon(answers.run())
    reads = writes = errors = 0
    figures = []
    failures = []
    for shape, (name, error_count) in enumerate(ERROR_SHAPES):
        what = f"{error_count} ReadErrors among {ERROR_READS} answers"
        base = ERROR_BASE_LINE + ERROR_SHAPE_LINES * shape
        read_lines = [base + index for index in range(ERROR_READS)]
        failing = {read_lines[position] for position in error_positions(error_count)}
        env.host.error_lines.update(failing)
        errors += error_count
        answers.clear()

        # writes in, every WriteDone held
        env.host.hold_writes = True
        sent_before = env.host.write_requests
        for number, awid in enumerate(ids):
            data = bytes(rng.getrandbits(8) for _ in range(defs.LINE_BYTES))
            env.write(line_address(base + ERROR_WRITE_OFFSET + number), data, awid, size=6)
        writes += ERROR_WRITES
        await env.wait_for(lambda: env.aw_accepted == writes and len(env.host.held) == ERROR_WRITES
                           and env.host.write_requests - sent_before == ERROR_WRITES, 20000,
                           f"{what}: every WriteSectors sent")
        watch.start_batch()
        write_ids = dict(watch.write_ids)

        # reads in, every answer held
        env.host.hold_all = True
        requested_before = env.host.read_requests
        for index, line in enumerate(read_lines):
            env.read(*sector_read(line, index % defs.SECTORS)[:2], arid=index, size=4)
        reads += ERROR_READS
        await env.wait_for(lambda: env.ar_accepted == reads
                           and env.host.read_requests - requested_before == ERROR_READS
                           and len(env.host.held) == ERROR_WRITES + ERROR_READS, 20000,
                           f"{what}: every ReadSectors sent")
        held = {request.line: request for request in env.host.held if not request.write}
        order = [held[line] for line in read_lines]
        dones = sorted((request for request in env.host.held if request.write),
                       key=lambda request: write_ids[request.tag])

        # answers released together, the WriteDones four cycles behind them
        env.host.hold_all = False
        env.host.hold_writes = False
        released = env.cycle + 2
        env.host.release_in_order(released - 1, order, spacing=0)
        env.host.release_in_order(released + ERROR_LEAD_CYCLES - 1, dones, spacing=0)
        await env.drain(reads, writes, limit=20000)

        # every answer taken and every burst answered
        if set(taken) != set(ids) or set(given) != set(ids):
            raise CheckError(f"{what}: {len(taken)} WriteDones taken and {len(given)} B for {ERROR_WRITES} writes")
        if set(answers.answered) != set(read_lines) or set(answers.given) != set(range(ERROR_READS)):
            raise CheckError(f"{what}: {len(answers.answered)} answers taken and {len(answers.given)} R bursts "
                             f"for {ERROR_READS} reads")
        arrived = dones[0].queued
        if any(request.queued != released for request in order) or any(r.queued != arrived for r in dones):
            raise CheckError(f"{what}: answers joined their queues over several cycles, so the case is not the one meant")

        # the stimulus: ReadData back to back, s_rsp never idle, R and B ready high
        data_taken = sorted(answers.answered[line] for line in read_lines if line not in failing)
        error_last = max(answers.answered[line] for line in failing)
        rsp_last = max(taken.values())
        dat_idle = between(answers.dat_idle, released, data_taken[-1])
        rsp_idle = sum(1 for cycle in monitor.rsp_idle
                       if released <= cycle <= error_last or arrived <= cycle <= rsp_last)
        if dat_idle or rsp_idle:
            raise CheckError(f"{what}: the testbench left s_dat idle {dat_idle} cycles or s_rsp idle {rsp_idle} "
                             f"cycles while answers waited, so it measures the stimulus")
        last_b = max(given.values())
        ready_low = between(answers.r_low, released, last_b) + between(watch.b_low, released, last_b)
        if ready_low:
            raise CheckError(f"{what}: R or B ready low in {ready_low} cycles, so the figures measure the master")
        if data_taken[-1] <= arrived:
            raise CheckError(f"case not reached: {what}: the ReadData ended at cycle {data_taken[-1]}, before "
                             f"the WriteDones joined s_rsp at {arrived}")

        # waits from the earliest offer that s_rsp at one a cycle allows
        earliest = {}
        offer = None
        for request in [request for request in order if request.line in failing] + dones:
            offer = request.queued if offer is None else max(request.queued, offer + 1)
            if request.write:
                earliest[write_ids[request.tag]] = offer
        waits = {awid: given[awid] - earliest[awid] for awid in ids}
        worst = max(ids, key=lambda awid: waits[awid])
        from_offer = max(given[awid] - offered[awid] for awid in ids)
        r_rate, r_busy = busy_rate([answers.answered[line] for line in read_lines], answers.given.values())
        b_rate, b_busy = busy_rate(taken.values(), given.values())
        env.log.info(f"{what}: answers joined their queues at cycle {released}, WriteDones at {arrived}; "
                     f"ReadData taken from {data_taken[0]} to {data_taken[-1]}, WriteDones from "
                     f"{min(taken.values())} to {rsp_last} (s_rsp_ready low {between(monitor.rsp_held, released, rsp_last)} "
                     f"cycles), B from {min(given.values())} to {last_b} (first {min(given.values()) - arrived} "
                     f"cycles after the WriteDones joined s_rsp); longest B wait {waits[worst]} cycles (ID {worst}, "
                     f"earliest offer {earliest[worst]}), {from_offer} from the WriteDone's own first offer; "
                     f"R {r_rate:.3f} beats a cycle over {r_busy} cycles with work, B {b_rate:.3f} over {b_busy}")
        figures += [f"FIGURE b_wait_longest_behind_read_errors_{name} {waits[worst]} target {WAIT_BOUND}",
                    f"FIGURE r_beats_per_cycle_behind_read_errors_{name} {r_rate:.3f} target {TARGET}",
                    f"FIGURE b_beats_per_cycle_behind_read_errors_{name} {b_rate:.3f} target {TARGET}"]
        late = sum(1 for awid in ids if waits[awid] > WAIT_BOUND)
        if late:
            failures.append(f"{what}: {late} of {ERROR_WRITES} B over {WAIT_BOUND} cycles, longest ID {worst} "
                            f"could be offered at cycle {earliest[worst]} and was answered at {given[worst]} "
                            f"({waits[worst]} cycles, ReadData taken until {data_taken[-1]})")
        for channel, rate in (("R", r_rate), ("B", b_rate)):
            if rate < FLOOR:
                failures.append(f"{what}: {channel} carried {rate:.3f} beats a cycle while it had work, below {FLOOR}")

    for line in figures:
        env.log.info(line)
    write_figures(figures)
    model = env.model
    if (model.slverr_reads != errors or model.slverr_writes or model.reads_done != reads
            or model.writes_done != writes):
        raise CheckError(f"{model.reads_done} of {reads} reads and {model.writes_done} of {writes} writes done, "
                         f"{model.slverr_reads} reads with SLVERR for {errors} ReadErrors and "
                         f"{model.slverr_writes} writes with SLVERR")
    if failures:
        raise CheckError(f"{len(failures)} checks failed over {len(ERROR_SHAPES)} shapes: " + "; ".join(failures))
    export("b_wait_behind_read_errors")


BURST_WRITES = 128
BURST_FIRST_ID = 512
BURST_STREAM_READS = 2400
# name and reads of each line, each shape with a batch of writes of its own
BURST_SHAPES = (("four_per_line", 4), ("one_per_line", 1))
BURST_RELEASE_CYCLES = 600
# 3 cycles from m_req to m_phy_flit, 2 + 8 + 2 beyond the PHY, 4 from s_phy_flit to s_dat_valid
BURST_ANSWER_DELAY = 19
BURST_R_FLOOR = 0.668
BURST_B_FLOOR = 0.335
BURST_BASE_LINE = CPU_BASE_LINE + 0xA0000
BURST_SHAPE_LINES = 0x2000
BURST_READ_OFFSET = 0x100


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def r_and_b_under_write_burst(dut):
    """128 full-line writes (two 64-byte beats, AWSIZE 6) on IDs 512 to 639 to 128 lines, offered one a
    cycle, with every WriteDone held until all 128 WriteSectors are out. Then 2,400 64-byte reads (ARLEN 0,
    ARSIZE 6) are offered one a cycle, read n on ID n modulo 1,024. In the first batch they read 600 lines
    four times each at offsets 0, 64, 0 and 64, so line i is read on IDs 4i to 4i + 3. In the second,
    with a batch of writes of its own, they read 2,400 lines once each at offsets 0 and 64 in turn, so the
    stream lasts as long. 600 cycles after the stream's first AR the WriteDones are released together and
    offered on s_rsp one a cycle.

    From the first B of a batch to its last, R must carry at least 0.668 beats a cycle and B at least
    0.335, the rates given earlier for 64-byte reads under 128 WriteDones released at once. One beat a
    cycle each is checked by r_and_b_throughput. Every B must come within 64 cycles of the first cycle
    its WriteDone is offered on s_rsp (the budget of b_wait_under_streams), no B may be lost, and the
    scoreboard checks every read's data and the per-ID order. R and B ready stay high, and a batch whose
    WriteDones leave s_rsp idle between them fails as measuring the testbench. The case counts as not
    reached when R has no work waiting in more than 4 cycles from the first B to the last, or when the
    stream ends before the last B is due.

    The host model answers every ReadSectors 19 cycles after the m_req handshake. That is the answer
    latency at this port in a device agent with both PHY delays at 2 cycles and a far side that answers
    8 cycles after a ReadSectors flit reaches it: 3 cycles from m_req to m_phy_flit (1 in the packer,
    2 in the transmit pipeline), 2 through the PHY, 8 at the far side, 2 back, and 4 from s_phy_flit to
    s_dat_valid (2 in the receive pipeline and 2 in the DAT buffer), as the architecture gives them."""
    env = await unbounded_env(dut, (BURST_ANSWER_DELAY, BURST_ANSWER_DELAY))
    rng = env.rng
    work = StreamWork(env)
    cocotb.start_soon(work.run())
    monitor = ResponseMonitor(env)
    cocotb.start_soon(monitor.run())
    ids = range(BURST_FIRST_ID, BURST_FIRST_ID + BURST_WRITES)
    watch = WriteDoneWatch(env, ids)
    offered, taken, given = watch.offered, watch.taken, watch.given
    cocotb.start_soon(watch.run())
    reads = writes = 0
    figures = []
    failures = []
    for shape, (name, per_line) in enumerate(BURST_SHAPES):
        what = f"64-byte reads, {per_line} of each line"
        base = BURST_BASE_LINE + BURST_SHAPE_LINES * shape

        # writes in, every WriteDone held
        env.host.hold_writes = True
        sent_before = env.host.write_requests
        for number, awid in enumerate(ids):
            data = bytes(rng.getrandbits(8) for _ in range(defs.LINE_BYTES))
            env.write(line_address(base + number), data, awid, size=6)
        writes += BURST_WRITES
        await env.wait_for(lambda: env.aw_accepted == writes and len(env.host.held) == BURST_WRITES
                           and env.host.write_requests - sent_before == BURST_WRITES, 20000,
                           f"{what}: every WriteSectors sent")
        watch.start_batch()

        # read stream, the WriteDones released 600 cycles into it
        accepted_before = env.ar_accepted
        for index in range(BURST_STREAM_READS):
            line = base + BURST_READ_OFFSET + index // per_line
            env.read(line_address(line) + 64 * (index % 2), 64, index % (1 << defs.AXI_ID_W), size=6)
        reads += BURST_STREAM_READS
        await env.wait_for(lambda: env.ar_accepted > accepted_before, 1000, f"{what}: first AR of the stream")
        stream_start = env.cycle
        while env.cycle - stream_start < BURST_RELEASE_CYCLES:
            await env.wait_cycles(1)
        work.cycles = []
        work.recording = True
        work.b_owed = BURST_WRITES
        env.host.hold_writes = False
        released = env.cycle
        env.host.release(released)
        await env.wait_for(lambda: len(given) == BURST_WRITES, 20000,
                           f"{what}: every B of the batch")
        work.recording = False
        await env.drain(reads, writes, limit=40000)

        # every WriteDone offered, taken and answered
        if set(offered) != set(ids) or set(taken) != set(ids) or set(given) != set(ids):
            raise CheckError(f"{what}: {len(offered)} WriteDones offered, {len(taken)} taken and {len(given)} B "
                             f"for {BURST_WRITES} writes")
        first_b = min(given.values())
        last_b = max(given.values())
        last_offer = max(offered.values())
        r_end = env.r_beats[-1]
        if r_end <= last_offer + WAIT_BOUND:
            raise CheckError(f"case not reached: {what}: the stream ended at cycle {r_end}, before the last B "
                             f"was due at cycle {last_offer + WAIT_BOUND}")
        window = [record for record in work.cycles if first_b <= record.cycle <= last_b]
        r_idle = sum(1 for record in window if not record.r_work)
        if r_idle > RB_R_IDLE_LIMIT:
            raise CheckError(f"case not reached: {what}: R had no work waiting in {r_idle} of the "
                             f"{last_b - first_b + 1} cycles from the first B to the last, over {RB_R_IDLE_LIMIT}")
        held = sum(1 for record in window if not record.ready)
        if held:
            raise CheckError(f"{what}: R or B ready low in {held} cycles from the first B to the last, "
                             f"so the figures measure the master")
        done_taken = sorted(taken.values())
        rsp_idle = between(monitor.rsp_idle, done_taken[0], done_taken[-1])
        if rsp_idle:
            raise CheckError(f"{what}: the testbench left s_rsp idle {rsp_idle} cycles between the WriteDones "
                             f"of the batch, so it measures the stimulus")

        # rates from the first B to the last, and the B waits
        span = last_b - first_b + 1
        r_rate = between(env.r_beats, first_b, last_b) / span
        b_rate = between(monitor.b_beats, first_b, last_b) / span
        waits = {awid: given[awid] - offered[awid] for awid in ids}
        worst = max(ids, key=lambda awid: waits[awid])
        gap, gap_start = longest_gap(offered.values(), given.values(), min(offered.values()), last_b)
        env.log.info(f"{what}: released at cycle {released}, {released - stream_start} "
                     f"cycles after the first AR at {stream_start}; WriteDones offered from {min(offered.values())} "
                     f"to {last_offer} (s_rsp_ready low {between(monitor.rsp_held, released, done_taken[-1])} "
                     f"cycles), B from {first_b} to {last_b} with R idle for want of work in {r_idle} of them, stream "
                     f"ended at {r_end}; longest B wait "
                     f"{waits[worst]} cycles (ID {worst}), longest run without a B while one was owed {gap} "
                     f"cycles from {gap_start}")
        figures += [f"FIGURE r_beats_per_cycle_under_write_burst_{name} {r_rate:.3f} target {TARGET}",
                    f"FIGURE b_beats_per_cycle_under_write_burst_{name} {b_rate:.3f} target {TARGET}",
                    f"FIGURE b_wait_longest_under_write_burst_{name} {waits[worst]} target {WAIT_BOUND}"]
        if r_rate < BURST_R_FLOOR or b_rate < BURST_B_FLOOR:
            failures.append(f"{what}: R {r_rate:.3f} and B {b_rate:.3f} beats a cycle over the {span} cycles "
                            f"from the first B at {first_b} to the last at {last_b}, floors {BURST_R_FLOOR} "
                            f"and {BURST_B_FLOOR}")
        late = sum(1 for awid in ids if waits[awid] > WAIT_BOUND)
        if late:
            failures.append(f"{what}: {late} of {BURST_WRITES} B over {WAIT_BOUND} cycles, longest ID {worst} "
                            f"offered at cycle {offered[worst]} and answered at {given[worst]} ({waits[worst]} "
                            f"cycles, {between(env.r_beats, offered[worst], given[worst])} R beats meanwhile)")

    for line in figures:
        env.log.info(line)
    write_figures(figures)
    model = env.model
    if model.slverr_reads or model.slverr_writes or model.reads_done != reads or model.writes_done != writes:
        raise CheckError(f"{model.reads_done} of {reads} reads and {model.writes_done} of {writes} writes done, "
                         f"{model.slverr_reads} and {model.slverr_writes} with SLVERR")
    if failures:
        raise CheckError(f"{len(failures)} checks failed over {len(BURST_SHAPES)} batches: " + "; ".join(failures))
    export("r_and_b_under_write_burst")


def burst_of(address, length, burst, size):
    beats = (length + address % (1 << size) + (1 << size) - 1) >> size
    return Burst(address, beats - 1, size, int(burst))


def pick_read(rng, line, allowed):
    """A random read of line whose sector mask passes `allowed`, else a one-sector read that does."""
    for _ in range(40):
        read = random_read(rng, line)
        if allowed(burst_of(*read).sector_mask()):
            return read
    sectors = [sector for sector in range(defs.SECTORS) if allowed(1 << sector)]
    return sector_read(line, rng.choice(sectors)) if sectors else None


def line_plan(rng, line, granule):
    """Reads of one line that join one MSHR whatever the timing: a first read, reads inside the
    granules it asks for, then reads of sectors not asked for yet (merged or sent as follow-ups).
    Returns the reads, the sectors the MSHR must ask for and those its reads need."""
    first = random_read(rng, line)
    needed = burst_of(*first).sector_mask()
    asked = granule_mask(needed, granule)
    reads = [first]
    for _ in range(rng.randint(0, 2)):
        read = pick_read(rng, line, lambda mask: mask & ~asked == 0)
        needed |= burst_of(*read).sector_mask()
        reads.append(read)
    for _ in range(rng.randint(0, 3)):
        read = pick_read(rng, line, lambda mask: mask & asked == 0)
        if read is None:
            break
        mask = burst_of(*read).sector_mask()
        needed |= mask
        asked |= granule_mask(mask, granule)
        reads.append(read)
    return reads, asked, needed


def rejected_write(env, rng, line, awid):
    """A write crossing into the next line, or a FIXED write, of random length."""
    base = line_address(line)
    if rng.random() < 0.5:
        start = rng.randrange(80, defs.LINE_BYTES)
        length = rng.randint(defs.LINE_BYTES - start + 1, defs.LINE_BYTES - start + 48)
        env.write(base + start, bytes(rng.getrandbits(8) for _ in range(length)), awid, size=rng.choice((4, 5, 6)))
    else:
        length = 16 * rng.randint(2, 4)
        env.write(base + 16 * rng.randrange(4), bytes(rng.getrandbits(8) for _ in range(length)), awid,
                  burst=AxiBurstType.FIXED, size=4)


STATS_ROUNDS = (0, 1, 2, 3, 3, 2, 1, 0)
STATS_LINES = 10
STATS_WRITES = 3
QUIET_CYCLES = 60


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def statistics(dut):
    """Rounds of reads at every granule whose MSHRs are known, with writes beside them: stat_read,
    stat_write, stat_read_merged, stat_followup and mshr_count are checked with the answers held,
    stat_sectors_discarded once they are released."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    reads = writes = 0
    base = CPU_BASE_LINE + 0xD000
    for round_index, granule in enumerate(STATS_ROUNDS):
        env.set_granule(granule)
        env.host.hold_all = True
        env.host.hold_writes = True
        before = env.stats.snapshot()
        log_start = len(env.host.log)
        write_requests = env.host.write_requests
        first_line = base + 0x40 * round_index
        lines = [first_line + index for index in range(STATS_LINES)]
        write_lines = [first_line + 0x10 + index for index in range(STATS_WRITES)]

        plans = {line: line_plan(rng, line, granule) for line in lines}
        queues = {line: list(plan[0]) for line, plan in plans.items()}
        order = [line for line in lines for _ in queues[line]]
        rng.shuffle(order)
        # the writes go in at random points between the reads
        slots = sorted(rng.randrange(len(order) + 1) for _ in write_lines)
        for position in range(len(order) + 1):
            while slots and slots[0] == position:
                slots.pop(0)
                address, data, size = random_write(rng, write_lines[len(slots)])
                env.write(address, data, rng.randrange(16), size=size)
                writes += 1
            if position == len(order):
                break
            address, length, burst, size = queues[order[position]].pop(0)
            env.read(address, length, rng.randrange(16), burst, size)
            reads += 1
            if rng.random() < 0.3:
                await env.wait_cycles(rng.randint(1, 6))

        # answers held: every MSHR is open and counted
        await env.wait_for(lambda: env.ar_accepted == reads and env.aw_accepted == writes
                           and env.host.write_requests - write_requests == STATS_WRITES, 3000, "round accepted")
        quiet_from = (len(env.host.log), env.cycle)
        while env.cycle - quiet_from[1] < QUIET_CYCLES:
            await env.wait_cycles(1)
            if len(env.host.log) != quiet_from[0]:
                quiet_from = (len(env.host.log), env.cycle)
        what = f"round {round_index} at a {defs.GRANULE_BYTES[granule]}-byte granule"
        requests = env.host.log[log_start:]
        for line, (line_reads, asked, needed) in plans.items():
            sent = [request for request in requests if request.line == line]
            union = 0
            for request in sent:
                if request.mask & union:
                    raise CheckError(f"{what}: line {line:#x} asked sectors twice {[hex(r.mask) for r in sent]}")
                union |= request.mask
            if len({request.tag for request in sent}) != 1 or union != asked:
                raise CheckError(f"{what}: line {line:#x} with reads needing {needed:#04x} sent "
                                 f"{[(r.tag, hex(r.mask)) for r in sent]}, expected one tag asking {asked:#04x}")
        counted = env.stats.since(before)
        expected = {
            "read": len(order),
            "write": STATS_WRITES,
            "read_merged": len(order) - STATS_LINES,
            "followup": len(requests) - STATS_LINES,
        }
        seen = {name: counted[name] for name in expected}
        if seen != expected:
            raise CheckError(f"{what}: statistics pulses {seen}, expected {expected}")
        mshrs = value(dut.mshr_count)
        if mshrs != STATS_LINES + STATS_WRITES:
            raise CheckError(f"{what}: mshr_count {mshrs} with {STATS_LINES} read and {STATS_WRITES} write "
                             f"MSHRs open")
        if len(requests) > STATS_LINES:
            env.coverage.event("read_followup")

        # answers released: the spare sectors of every answer are discarded
        env.host.hold_all = False
        env.host.hold_writes = False
        env.host.release(env.cycle)
        await env.drain(reads, writes)
        spare = sum(defs.popcount(asked) - defs.popcount(needed) for _, asked, needed in plans.values())
        discarded = env.stats.since(before)["discarded"]
        if discarded != spare:
            raise CheckError(f"{what}: stat_sectors_discarded gave {discarded} sectors, expected {spare}")
    export("statistics")


COMPLETE_CYCLES = 2000


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def rejected_write_late_data(dut):
    """A rejected write whose W beats come 2 to 10 cycles after its AW, with gaps, gets SLVERR after its
    last beat, and the writes and reads behind it, also on its ID, complete."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.w_gate = WriteDataGate(rng, lags=(2, 10), gap=0.4)
    reject_lines = [CPU_BASE_LINE + 0xE000 + 4 * index for index in range(12)]
    for line in reject_lines:
        env.host.forbidden_lines.update((line, line + 1))
    good_lines = [CPU_BASE_LINE + 0xE100 + index for index in range(8)]
    reads = writes = 0
    for index, line in enumerate(reject_lines):
        awid = rng.randrange(8)
        rejected_write(env, rng, line, awid)
        writes += 1
        for _ in range(rng.randint(1, 3)):
            address, data, size = random_write(rng, rng.choice(good_lines))
            env.write(address, data, awid if rng.random() < 0.5 else rng.randrange(8), size=size)
            writes += 1
        for _ in range(rng.randint(1, 3)):
            address, length, burst, size = random_read(rng, rng.choice(good_lines))
            env.read(address, length, awid if rng.random() < 0.5 else rng.randrange(8), burst, size)
            reads += 1
        await env.wait_for(lambda: env.aw_accepted == writes and env.ar_accepted == reads
                           and env.model.outstanding() == 0, COMPLETE_CYCLES,
                           f"rejected write {index} and the bursts behind it completed")
        env.coverage.event("rejected_write_late_data")
    await env.drain(reads, writes)
    if env.model.slverr_writes != len(reject_lines):
        raise CheckError(f"{env.model.slverr_writes} writes got SLVERR, expected the {len(reject_lines)} rejected")
    export("rejected_write_late_data")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def rejected_writes_in_a_row(dut):
    """Runs of rejected writes, each followed at once by a legal write on its ID or another, with W 0 to
    10 cycles behind AW: B in per-ID order and every write completes."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.w_gate = WriteDataGate(rng, lags=(0, 10), gap=0.2)
    reject_lines = [CPU_BASE_LINE + 0xE200 + 4 * index for index in range(8)]
    for line in reject_lines:
        env.host.forbidden_lines.update((line, line + 1))
    good_lines = [CPU_BASE_LINE + 0xE300 + index for index in range(8)]
    reads = writes = rejected = 0
    for run in range(10):
        for _ in range(rng.randint(2, 5)):
            awid = rng.randrange(4)
            rejected_write(env, rng, rng.choice(reject_lines), awid)
            address, data, size = random_write(rng, rng.choice(good_lines))
            same = rng.random() < 0.5
            env.write(address, data, awid if same else rng.randrange(4), size=size)
            writes += 2
            rejected += 1
            env.coverage.event("rejected_write_then_write_same_id" if same else "rejected_write_then_write")
        if rng.random() < 0.5:
            address, length, burst, size = random_read(rng, rng.choice(good_lines))
            env.read(address, length, rng.randrange(4), burst, size)
            reads += 1
        await env.wait_for(lambda: env.aw_accepted == writes and env.ar_accepted == reads
                           and env.model.outstanding() == 0, COMPLETE_CYCLES,
                           f"run {run} of rejected writes completed")
    await env.drain(reads, writes)
    if env.model.slverr_writes != rejected:
        raise CheckError(f"{env.model.slverr_writes} writes got SLVERR, expected the {rejected} rejected")
    export("rejected_writes_in_a_row")
