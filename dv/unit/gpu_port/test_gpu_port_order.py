"""GPU port: per-ID order and completeness of R and B where WriteDones, reads, error answers and link downs meet."""

import os
from collections import Counter, defaultdict, deque
from dataclasses import dataclass

import cocotb
from cocotbext.axi import AxiBurstType

from dv.model import defs
from dv.model.flit import Header
from dv.model.memory import CheckError

from gpu_port_cover import MEETINGS, export
from gpu_port_env import WAITERS, WALK_DELAY_CYCLES, GpuPortEnv, value
from gpu_port_traffic import CPU_BASE_LINE, line_address, random_read, random_write, sector_read
from test_gpu_port_perf import WriteDoneWatch, write_figures

SCALE = int(os.environ.get("RK_TEST_SCALE", "1"))
TIMEOUT_US = 2000 * SCALE
STARTUP_CYCLES = 300

# Meeting windows, in cycles
SUCCESSOR_WINDOW = 8
PAIR_WINDOW = 3
BURST_RUN = 8
REUSE_WINDOW = 4
REUSE_SLACK = 4

FEW_IDS = (0, 1, 2, 3)
# 93 IDs across the whole range, few enough that an ID often gets a new read as its last one is served
MANY_IDS = tuple(range(5, 1024, 11))
WRITE_IDS = (0, 1, 2, 3)
STREAMS = ((FEW_IDS, 4), (FEW_IDS, 1), (MANY_IDS, 4), (MANY_IDS, 1))
WRITE_LINES = [CPU_BASE_LINE + 0x3F000 + index for index in range(48)]
READ_BASE = CPU_BASE_LINE + 0x40000
ERR_CODES = (defs.ERR_SLVERR, defs.ERR_DECERR, defs.ERR_POISON, defs.ERR_LINK, defs.ERR_PROTOCOL)


class OrderEnv(GpuPortEnv):
    """The GPU port testbench, counting the meetings of R, B, WriteDones and link downs that the ports show."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.meetings = Counter()
        self.write_position = {}
        self.next_position = Counter()
        self.r_successor = {}
        self.b_successor = {}
        self.last_done = {}
        self.done_run = (None, 0)
        self.recent_done = []
        self.owed_at_abort = {}
        self.last_r_last = None
        self.last_b = None
        self.last_done_cycle = None
        self.done_count = 0
        self.peak_waiters = 0
        self.read_data = defaultdict(list)
        self.doom_at_drop = True
        self.doomed_reads = 0
        self.axi.read_if.r_channel.queue_occupancy_limit = 1 << 16
        self.axi.write_if.b_channel.queue_occupancy_limit = 1 << 16

    def hit(self, name):
        self.meetings[name] += 1
        self.coverage.meeting(name)

    def report(self, names):
        self.log.info("meetings: " + ", ".join(f"{name} {self.meetings[name]}" for name in MEETINGS)
                      + f"; peak {self.peak_waiters} bursts open")
        missed = [name for name in names if not self.meetings[name]]
        if missed:
            raise CheckError(f"case not reached: no {', '.join(missed)}")

    def _sample(self):
        heads = self._heads() if value(self.dut.rst_n) else None
        super()._sample()
        if heads is not None and not self.in_reset:
            self._meet(*heads)
            if self.drop_cycle == self.cycle and self.doom_at_drop:
                self._doom_reads()

    def _doom_reads(self):
        """At a link drop, every open read that no ReadData beat of its sectors has reached since its AR must
        fail. A read never takes data that arrived before it was taken, so its request is still on the link."""
        for queue in self.model.reads.values():
            for record in queue:
                if not record.accepted or record.must_fail:
                    continue
                needed = record.burst.sector_mask()
                if not any(cycle >= record.cycle and mask & needed
                           for cycle, mask in self.read_data.get(record.burst.line, ())):
                    record.must_fail = True
                    self.doomed_reads += 1

    def _heads(self):
        """The bursts that this cycle's last R beat and B belong to, and the write of a WriteDone taken,
        looked up before the scoreboards retire them."""
        dut = self.dut
        r_last = b = done = None
        if value(dut.s_axi_rvalid) and value(dut.s_axi_rready) and value(dut.s_axi_rlast):
            rid = value(dut.s_axi_rid)
            queue = self.model.reads.get(rid)
            r_last = (rid, queue[0].number if queue else None)
        if value(dut.s_axi_bvalid) and value(dut.s_axi_bready):
            bid = value(dut.s_axi_bid)
            queue = self.model.writes.get(bid)
            b = (bid, queue[0].number if queue else None)
        if value(dut.s_rsp_valid) and value(dut.s_rsp_ready):
            header = Header.decode(value(dut.s_rsp_header))
            if header.opcode == defs.OP_WRITE_DONE:
                done = (header, self.writes_on_link.get(header.tag))
        # Every beat counts, also one that a link down cuts off, which link_down_cuts_answer checks
        if value(dut.s_dat_valid) and value(dut.s_dat_ready):
            header = Header.decode(value(dut.s_dat_header))
            self.read_data[header.line].append((self.cycle, header.mask))
        return r_last, b, done

    def _meet(self, r_last, b, done):
        dut = self.dut
        cycle = self.cycle
        model = self.model

        # R and B serves
        if r_last:
            self.last_r_last = cycle
            rid, number = r_last
            armed = self.r_successor.pop(rid, None)
            if armed and armed[0] == number and cycle - armed[1] <= SUCCESSOR_WINDOW:
                self.hit("r_successor_near_last_beat")
        if b:
            self.last_b = cycle
            bid, number = b
            armed = self.b_successor.pop(bid, None)
            if armed and armed[0] == number and cycle - armed[1] <= SUCCESSOR_WINDOW:
                self.hit("b_successor_near_b")
            due = self.owed_at_abort.pop(number, None)
            if due is not None and cycle > due:
                self.hit("write_done_b_owed_at_abort")
        if r_last and b:
            self.hit("r_last_with_b")
            if r_last[0] == b[0]:
                self.hit("r_last_with_b_same_id")

        # new waiters behind a single one of their ID
        taken = False
        if value(dut.s_axi_arvalid) and value(dut.s_axi_arready):
            taken = True
            arid = value(dut.s_axi_arid)
            queue = model.reads[arid]
            if len(queue) == 2:
                self.r_successor[arid] = (queue[0].number, cycle)
            elif len(queue) == 1 and r_last and r_last[0] == arid:
                self.hit("r_successor_near_last_beat")
        if value(dut.s_axi_awvalid) and value(dut.s_axi_awready):
            taken = True
            awid = value(dut.s_axi_awid)
            queue = model.writes[awid]
            self.write_position[queue[-1].number] = self.next_position[awid]
            self.next_position[awid] += 1
            if len(queue) == 2:
                self.b_successor[awid] = (queue[0].number, cycle)
            elif len(queue) == 1 and b and b[0] == awid:
                self.hit("b_successor_near_b")

        # WriteDones
        if done:
            header, record = done
            self.last_done_cycle = cycle
            self.done_count += 1
            if header.err:
                self.hit("write_done_error")
            previous, run = self.done_run
            run = run + 1 if previous == cycle - 1 else 1
            self.done_run = (cycle, run)
            if run == BURST_RUN:
                self.hit("write_done_burst")
            if record is not None:
                position = self.write_position.get(record.number)
                last = self.last_done.get(record.id)
                if last is not None and position is not None and cycle - last[1] <= PAIR_WINDOW:
                    if last[0] == position - 1:
                        self.hit("write_done_pair_in_order")
                    elif last[0] == position + 1:
                        self.hit("write_done_pair_reversed")
                self.last_done[record.id] = (position, cycle)
                if any(other.number < record.number and other.sent_cycle is not None and not other.write_done
                       for other in model.writes[record.id] if other.accepted):
                    self.hit("write_done_overtakes_same_id")
                self.recent_done.append((cycle, record.number, header.tag))

        # link down among WriteDones: the walk reaches MSHR t no earlier than 16 + t cycles later
        if value(dut.link_down):
            for when, number, tag in self.recent_done:
                if when == cycle:
                    self.hit("write_done_in_link_down_cycle")
                elif when == cycle - 1:
                    self.hit("write_done_cycle_before_link_down")
                self.owed_at_abort[number] = cycle + WALK_DELAY_CYCLES + tag
        self.recent_done = [entry for entry in self.recent_done if entry[0] > cycle - 3]

        # waiter slots
        open_bursts = model.outstanding()
        if open_bursts > WAITERS:
            raise CheckError(f"cycle {cycle}: {open_bursts} bursts taken and not yet answered, "
                             f"more than the {WAITERS} waiter slots")
        self.peak_waiters = max(self.peak_waiters, open_bursts)
        if open_bursts == WAITERS:
            self.hit("waiters_full")
        if (taken and open_bursts >= WAITERS - REUSE_SLACK
                and self.last_r_last is not None and cycle - self.last_r_last <= REUSE_WINDOW
                and self.last_b is not None and cycle - self.last_b <= REUSE_WINDOW):
            self.hit("waiter_reused_after_r_and_b")


class Traffic:
    """Read and write streams fed from coroutines, with held WriteDones let go in shuffled bursts."""

    def __init__(self, env, write_ids=WRITE_IDS, write_lines=WRITE_LINES):
        self.env = env
        self.rng = env.rng
        self.write_ids = write_ids
        self.write_lines = write_lines
        self.next_line = READ_BASE
        self.reads = 0
        self.writes = 0
        self.releasing = False

    async def read_stream(self, count, ids, per_line, ahead=32, overlap=0.03):
        """`count` random reads, `per_line` of each fresh line, a few of them of the written lines."""
        env = self.env
        rng = self.rng
        first = self.next_line
        self.next_line += (count + per_line - 1) // per_line
        for index in range(count):
            line = rng.choice(self.write_lines) if rng.random() < overlap else first + index // per_line
            address, length, burst, size = random_read(rng, line)
            env.read(address, length, rng.choice(ids), burst, size)
            self.reads += 1
            while self.reads - env.ar_accepted > ahead:
                await env.wait_cycles(1)

    async def write_stream(self, count, cap, gaps=(0, 12)):
        """`count` random writes on the write IDs, at most `cap` of them unanswered at a time."""
        env = self.env
        rng = self.rng
        for _ in range(count):
            while self.writes - env.model.writes_done >= cap:
                await env.wait_cycles(1)
            address, data, size = random_write(rng, rng.choice(self.write_lines))
            env.write(address, data, rng.choice(self.write_ids), size=size)
            self.writes += 1
            await env.wait_cycles(rng.randint(*gaps))

    def release_burst(self, sizes=(1, 40), oldest=600):
        """Let a random set of held WriteDones go in shuffled order, with every one held longer than `oldest`
        cycles. Most bursts land back to back, the rest a few cycles apart."""
        env = self.env
        rng = self.rng
        held = [request for request in env.host.held if request.write]
        if not held:
            return 0
        chosen = rng.sample(held, min(len(held), rng.randint(*sizes)))
        picked = {id(request) for request in chosen}
        chosen += [request for request in held if id(request) not in picked and env.cycle - request.cycle > oldest]
        rng.shuffle(chosen)
        spacing = 1 if rng.random() < 0.7 else rng.randint(2, 6)
        env.host.release_in_order(env.cycle, chosen, spacing)
        return len(chosen)

    async def release_bursts(self, gaps=(20, 200), sizes=(1, 40)):
        while self.releasing:
            await self.env.wait_cycles(self.rng.randint(*gaps))
            if self.releasing:
                self.release_burst(sizes)

    async def run_round(self, reads, ids, per_line, writes, cap, gaps=(20, 200)):
        """Both streams with bursts of WriteDones let go under them, then every WriteDone let go and the port
        drained."""
        env = self.env
        env.host.hold_writes = True
        self.releasing = True
        releaser = cocotb.start_soon(self.release_bursts(gaps))
        streams = [cocotb.start_soon(self.read_stream(reads, ids, per_line)),
                   cocotb.start_soon(self.write_stream(writes, cap))]
        for stream in streams:
            await stream
        await self.finish(releaser)

    async def finish(self, releaser):
        env = self.env
        self.releasing = False
        await releaser
        env.host.hold_writes = False
        env.host.release(env.cycle)
        await env.drain(self.reads, self.writes, limit=40000)


BACK_PRESSURE = {"r": 0.2, "b": 0.3}
ROUND_READS = 1200 * SCALE
ROUND_WRITES = 120 * SCALE
ROUND_CAP = 96


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def write_dones_under_reads(dut):
    """Writes on IDs 0 to 3 keep up to 96 WriteDones held, which are let go in shuffled bursts under four read
    streams in turn: on IDs 0 to 3 and on 93 IDs spread over the 1,024, four reads of each line and one. Every
    read returns its data in ID order, and every write gets one B OKAY in ID order after its WriteDone."""
    env = OrderEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.delay = (2, 40)
    traffic = Traffic(env)
    for index, (ids, per_line) in enumerate(STREAMS):
        env.axi_pauses(**(BACK_PRESSURE if index % 2 else {}))
        await traffic.run_round(ROUND_READS, ids, per_line, ROUND_WRITES, ROUND_CAP)
    if env.model.slverr_reads or env.model.slverr_writes:
        raise CheckError(f"{env.model.slverr_reads} reads and {env.model.slverr_writes} writes got SLVERR")
    env.report(["r_last_with_b", "r_last_with_b_same_id", "write_done_pair_in_order", "write_done_pair_reversed",
                "write_done_overtakes_same_id", "write_done_burst"])
    export("write_dones_under_reads")


DROP_MODES = ("offered", "after_taken", "random") * 3 * SCALE
DROP_READS = 500
DROP_WRITES = 60
DROP_CAP = 64
DROP_HELD = 16
WRITE_ERROR_RATE = 0.15


def drop_rule(env, mode):
    """When a link drop armed now comes: in the cycle the k-th WriteDone from now is offered, in the cycle after
    the k-th is taken, or 0 to 30 cycles from now."""
    rng = env.rng
    count = rng.randint(1, 8)
    if mode == "random":
        due = env.cycle + rng.randint(0, 30)
        return lambda: env.cycle >= due
    if mode == "offered":
        offers = []

        def offered():
            current = env.rsp.current
            if env.rsp.offering and current is not None and current[0].opcode == defs.OP_WRITE_DONE:
                offers.append(env.cycle)
            return len(offers) >= count
        return offered
    start = env.done_count

    def after_taken():
        return env.done_count - start >= count and env.last_done_cycle == env.cycle - 1
    return after_taken


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def write_dones_link_down(dut):
    """As write_dones_under_reads, with 15% of the WriteDones carrying an error, and a link down in each of 9
    rounds while a burst of 8 to 40 WriteDones lands: in the cycle a WriteDone is offered, in the cycle after
    one is taken, or at a random cycle. The link is back 2 to 300 cycles later. Every write gets exactly one
    B in ID order, SLVERR for an erroring WriteDone or a WriteDone lost with the link, either answer for a
    WriteDone taken before the link fell, and OKAY otherwise. A read open at the link down with no data of its
    sectors taken since its AR gets SLVERR."""
    env = OrderEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.host.delay = (2, 40)
    env.host.write_error_match = lambda request: rng.random() < WRITE_ERROR_RATE
    env.host.write_error_codes = ERR_CODES
    traffic = Traffic(env)
    drops = []
    for index, mode in enumerate(DROP_MODES):
        ids, per_line = STREAMS[index % len(STREAMS)]
        env.axi_pauses(**(BACK_PRESSURE if index % 2 else {}))
        env.host.hold_writes = True
        streams = [cocotb.start_soon(traffic.read_stream(DROP_READS, ids, per_line)),
                   cocotb.start_soon(traffic.write_stream(DROP_WRITES, DROP_CAP, gaps=(0, 6)))]
        await env.wait_for(lambda: sum(1 for request in env.host.held if request.write) >= DROP_HELD, 20000,
                           f"round {index}: {DROP_HELD} WriteDones held")

        # a burst lands, and the link falls among it
        traffic.release_burst(sizes=(8, 40))
        before = env.drop_cycle
        env.drop_link(drop_rule(env, mode))
        await env.wait_for(lambda: env.drop_cycle != before, 2000, f"round {index}: link drop ({mode})")
        down = rng.randint(2, 300)
        drops.append((mode, env.drop_cycle, down))
        await env.bring_up(cycles=down)

        # the rest of the round with bursts let go under the reads
        traffic.releasing = True
        releaser = cocotb.start_soon(traffic.release_bursts(gaps=(40, 160)))
        for stream in streams:
            await stream
        await traffic.finish(releaser)
    env.log.info("link drops (rule, cycle, cycles down): " + ", ".join(f"{m} {c} {d}" for m, c, d in drops)
                 + f"; {env.doomed_reads} reads open at a drop had no data and must fail")
    if not env.model.slverr_writes or not env.doomed_reads:
        raise CheckError(f"case not reached: {env.model.slverr_writes} writes got SLVERR and {env.doomed_reads} "
                         f"reads had to")
    env.report(["write_done_error", "write_done_in_link_down_cycle", "write_done_cycle_before_link_down",
                "write_done_b_owed_at_abort", "write_done_overtakes_same_id"])
    export("write_dones_link_down")


PRESSURE_READS = 6000 * SCALE
PRESSURE_WRITE_RATE = 0.1
PRESSURE_WRITE_IDS = tuple(range(8))
PRESSURE_WRITE_LINES = [CPU_BASE_LINE + 0x3E000 + index for index in range(256)]
PRESSURE_AHEAD = 48


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def waiter_slots_reused(dut):
    """At a 128-byte granule, reads of one or two sectors, eight to a line, on all IDs, with one write in ten
    on IDs 0 to 7. With every answer held, exactly 1,024 bursts are taken. Then answers and WriteDones are
    let go at random, about one a cycle, while reads keep the intake full and R and B ready toggle, so the
    waiter slots are reused as both channels serve. No more than 1,024 bursts are ever open."""
    env = OrderEnv(dut, watchdog_cycles=5000)
    await env.start()
    env.set_granule(3)
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.host.delay = (1, 8)
    env.host.hold_all = True
    env.host.hold_writes = True
    reads = writes = 0

    def issue():
        nonlocal reads, writes
        if rng.random() < PRESSURE_WRITE_RATE:
            address, data, size = random_write(rng, rng.choice(PRESSURE_WRITE_LINES))
            env.write(address, data, rng.choice(PRESSURE_WRITE_IDS), size=size)
            writes += 1
            return
        line = READ_BASE + 0x8000 + reads // 8
        first = rng.randrange(8)
        address, length, burst, size = sector_read(line, first, rng.randint(1, min(2, 8 - first)))
        arid = rng.choice(PRESSURE_WRITE_IDS) if rng.random() < 0.2 else rng.randrange(1024)
        env.read(address, length, arid, burst, size)
        reads += 1

    # every answer held: the intake stops at the waiter slots
    for _ in range(WAITERS + 64):
        issue()
    quiet = 0
    taken = env.ar_accepted + env.aw_accepted
    while quiet < 150:
        await env.wait_cycles(1)
        now = env.ar_accepted + env.aw_accepted
        quiet = quiet + 1 if now == taken else 0
        taken = now
    if env.model.outstanding() != WAITERS:
        raise CheckError(f"with every answer held, {env.model.outstanding()} bursts open, expected {WAITERS} "
                         f"(mshr_count {value(dut.mshr_count)})")

    # answers let go at random under a full intake
    running = [True]

    async def let_go():
        while running[0]:
            await env.wait_cycles(rng.randint(1, 12))
            held = env.host.held
            if held:
                env.host.release_in_order(env.cycle, rng.sample(held, min(len(held), rng.randint(1, 12))))

    async def toggle_ready():
        while running[0]:
            env.axi_pauses(r=rng.choice((0.0, 0.3, 0.6)), b=rng.choice((0.0, 0.3, 0.6)))
            await env.wait_cycles(rng.randint(200, 600))

    tasks = [cocotb.start_soon(let_go()), cocotb.start_soon(toggle_ready())]
    while reads < PRESSURE_READS:
        while reads + writes - env.ar_accepted - env.aw_accepted < PRESSURE_AHEAD:
            issue()
        await env.wait_cycles(1)
    running[0] = False
    for task in tasks:
        await task
    env.axi_pauses()
    env.host.hold_all = False
    env.host.hold_writes = False
    env.host.release(env.cycle)
    await env.drain(reads, writes, limit=40000)
    if env.model.slverr_reads or env.model.slverr_writes:
        raise CheckError(f"{env.model.slverr_reads} reads and {env.model.slverr_writes} writes got SLVERR")
    env.report(["waiters_full", "waiter_reused_after_r_and_b", "r_last_with_b", "r_successor_near_last_beat",
                "b_successor_near_b"])
    export("waiter_slots_reused")


CUT_LINE = READ_BASE + 0xC000
CUT_READS = ((0, 4, 1), (0, 2, 2), (0, 8, 3))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_down_cuts_answer(dut):
    """At a 128-byte granule, reads of sectors 0 to 3, 0 and 1, and the whole line share one ReadSectors. The
    link goes down in the cycle the port takes the first four-slot beat of its ReadData, and the rest of the
    packet is never offered. The whole-line read lacks sectors of the cut beats, so it gets SLVERR. The two
    reads whose sectors all came in the taken beat count as answered and may complete with OKAY and their
    data, which the model checks, or with SLVERR. A read of the line after the return gets its data."""
    env = OrderEnv(dut)
    # the reads are checked below, all three at once
    env.doom_at_drop = False
    env.set_granule(3)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.hold_all = True
    for first, count, arid in CUT_READS:
        address, length, burst, size = sector_read(CUT_LINE, first, count)
        env.read(address, length, arid, burst, size)
    reads = len(CUT_READS)
    await env.wait_for(lambda: env.ar_accepted == reads and len(env.host.held) == 1, 1000, "one ReadSectors held")
    request = env.host.held[0]
    if request.mask != 0xFF:
        raise CheckError(f"ReadSectors mask {request.mask:#04x} for reads at a 128-byte granule")
    records = [queue[-1] for queue in (env.model.reads[arid] for _, _, arid in CUT_READS)]

    def first_beat_offered():
        current = env.dat.current
        return (env.dat.offering and env.dat.beat == 0 and current is not None
                and current[0].opcode == defs.OP_READ_DATA and current[0].line == CUT_LINE)

    env.host.hold_all = False
    env.drop_link(first_beat_offered)
    env.host.release(env.cycle)
    await env.wait_for(lambda: env.drop_cycle is not None, 1000, "link drop at the first ReadData beat")
    if not any(cycle == env.drop_cycle for cycle, _ in env.read_data[CUT_LINE]):
        raise CheckError(f"case not reached: the first ReadData beat was not taken in the link_down cycle "
                         f"{env.drop_cycle}")
    await env.bring_up()
    await env.drain(reads, 0)
    address, length, burst, size = sector_read(CUT_LINE, 0, 8)
    env.read(address, length, 4, burst, size)
    await env.drain(reads + 1, 0)

    answered = [f"read of {count} sectors from sector {first} on ID {arid}: "
                f"{'OKAY' if {resp for _, resp in record.beats} == {defs.RESP_OKAY} else 'SLVERR'}"
                for (first, count, arid), record in zip(CUT_READS, records)]
    env.log.info("; ".join(answered))
    # a beat carries up to SLOTS sectors, the next set bits of the packet's mask
    taken = [mask for cycle, mask in env.read_data[CUT_LINE] if cycle <= env.drop_cycle]
    sectors = [sector for sector in range(defs.SECTORS) if request.mask >> sector & 1]
    arrived = sum(1 << sector for sector in sectors[:defs.SLOTS * len(taken)])
    wrong = []
    for text, (first, count, _), record in zip(answered, CUT_READS, records):
        needed = ((1 << count) - 1) << first
        responses = {resp for _, resp in record.beats}
        if needed & ~arrived and responses != {defs.RESP_SLVERR}:
            wrong.append(f"{text}, with sectors {needed & ~arrived:#04x} cut off")
        elif len(responses) != 1:
            wrong.append(f"{text}, with OKAY and SLVERR beats mixed")
    if wrong:
        raise CheckError("wrong answer for a read whose ReadData was cut by the link down: " + "; ".join(wrong))
    export("link_down_cuts_answer")


ANSWER_ROUNDS = ((0, 0.0), (0, 0.2), (1, 0.0), (0, 0.2))
ANSWER_READS = 800 * SCALE
ANSWER_WRITES = 100 * SCALE
ANSWER_READ_IDS = tuple(range(12)) + tuple(range(100, 1024, 101))
ANSWER_WRITE_IDS = tuple(range(6))
ANSWER_WRITE_CAP = 48
ANSWER_WRITE_GAPS = (0, 16)
ANSWER_LINES_OPEN = 6
ANSWER_AHEAD = 24
ANSWER_HOLD_RATE = 0.85
ANSWER_ERROR_RATE = 0.35
ANSWER_WRITE_ERROR_RATE = 0.2
ANSWER_BURSTS = (4, 128)
ANSWER_BURST_GAPS = (10, 150)
ANSWER_OLDEST = 800
ANSWER_TOGETHER = 0.6
ANSWER_ACROSS_RATE = 0.15
ANSWER_RAGGED_RATE = 0.3
ANSWER_WRITE_LINE_READS = 0.04
B_WAIT_BOUND = 64


@dataclass
class Answer:
    request: object
    error: bool
    first: int
    last: int


class AnswerEnv(OrderEnv):
    """The order testbench, also noting the cycles in which each read answer is taken, ReadErrors met
    inside runs of ReadData, and every cycle out of reset with s_rsp_ready low.

    It also gives each WriteDone the cycle it would have been offered in had the port taken every RSP
    packet ahead of it on offer, one a cycle from the cycle each fell due. A WriteDone queued behind a
    ReadError that the port does not take is offered late, and its B wait counts from that cycle."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.answers = defaultdict(list)
        self.answer_of = {}
        self.rsp_low = []
        self.rsp_low_offered = 0
        self.dat_run = 0
        self.longest_dat_run = 0
        self.errors_in_data_runs = 0
        self.errors_held_in_data_runs = 0
        self.rsp_seen = set()
        self.rsp_slot = 0
        self.done_due = {}
        self.reset_seen = False

    def _sample(self):
        # rst_n rises after a clock edge, so the port leaves reset at the edge after the one where it is
        # first seen high
        out_of_reset = self.reset_seen
        self.reset_seen = bool(value(self.dut.rst_n))
        if self.reset_seen:
            self._watch_answers(out_of_reset)
        super()._sample()

    def _note(self, request, error, cycle):
        seen = self.answer_of.get(id(request))
        if seen is None:
            seen = Answer(request, error, cycle, cycle)
            self.answer_of[id(request)] = seen
            self.answers[request.line].append(seen)
        seen.last = cycle

    def _watch_answers(self, out_of_reset):
        dut = self.dut
        cycle = self.cycle
        rsp_ready = value(dut.s_rsp_ready)
        if not rsp_ready and out_of_reset:
            self.rsp_low.append((cycle, self.link_up))
            self.rsp_low_offered += value(dut.s_rsp_valid)

        # RSP packets in the order they fell due
        queued = ([self.rsp.current] if self.rsp.current is not None else []) + self.host.rsp_queue
        seen = self.rsp_seen
        self.rsp_seen = {id(request) for _, request in queued}
        for header, request in queued:
            if id(request) in seen:
                continue
            self.rsp_slot = max(cycle, self.rsp_slot + 1)
            record = self.writes_on_link.get(header.tag) if header.opcode == defs.OP_WRITE_DONE else None
            if record is not None:
                self.done_due[record.number] = self.rsp_slot

        dat_beat = bool(value(dut.s_dat_valid) and value(dut.s_dat_ready))
        if dat_beat and self.dat.current is not None:
            header, request, _ = self.dat.current
            if header.opcode == defs.OP_READ_DATA:
                self._note(request, False, cycle)
        run_before = self.dat_run
        self.dat_run = self.dat_run + 1 if dat_beat else 0
        self.longest_dat_run = max(self.longest_dat_run, self.dat_run)

        if value(dut.s_rsp_valid) and self.rsp.current is not None:
            header, request = self.rsp.current
            if header.opcode == defs.OP_READ_ERROR:
                # a ReadError at the head of RSP, with a WriteDone behind it, while ReadData answers are
                # taken back to back
                if dat_beat and run_before and any(waiting.opcode == defs.OP_WRITE_DONE
                                                   for waiting, _ in self.host.rsp_queue):
                    self.errors_in_data_runs += 1
                    self.errors_held_in_data_runs += int(not rsp_ready)
                if rsp_ready:
                    self._note(request, True, cycle)


class ErrorChoice:
    """Picks ReadError for a read request at random, except that a request sharing a sector with one
    already decided on its line gets the same answer.

    The ports do not show which of two requests of one sector served a read, so this keeps each read's
    response fixed all the same. A request that overlaps two decided ones with different answers gets
    a random one and is counted as a conflict."""

    def __init__(self, rng, rate, clean_lines):
        self.rng = rng
        self.rate = rate
        self.clean_lines = set(clean_lines)
        self.decided = defaultdict(list)
        self.choice = {}
        self.conflicts = 0

    def __call__(self, request):
        key = id(request)
        if key not in self.choice:
            self.choice[key] = self._decide(request)
        return self.choice[key]

    def _decide(self, request):
        if request.line in self.clean_lines:
            return False
        seen = {error for mask, error in self.decided[request.line] if mask & request.mask}
        if len(seen) == 1:
            error = seen.pop()
        else:
            self.conflicts += len(seen) > 1
            error = self.rng.random() < self.rate
        self.decided[request.line].append((request.mask, error))
        return error


def sectors_read(rng, line, first, end):
    """(address, length, burst, size) of a read of 16 to 128 bytes over sectors first to end - 1, now and
    then starting and ending inside its first and last sector."""
    start = first * defs.SECTOR_BYTES
    stop = end * defs.SECTOR_BYTES
    if end - first > 1 and rng.random() < ANSWER_RAGGED_RATE:
        start += rng.randrange(defs.SECTOR_BYTES)
        stop = max(stop - rng.randrange(defs.SECTOR_BYTES), start + defs.SECTOR_BYTES)
    return line_address(line) + start, stop - start, AxiBurstType.INCR, rng.choice((4, 4, 5, 6))


def line_reads(rng, line, ids):
    """Reads of one line that mostly follow up on each other: the line is cut into two to four runs of
    sectors and each run is read once, with up to three more reads inside a run and now and then one
    across two runs, all in random order on random IDs."""
    cuts = sorted(rng.sample(range(1, defs.SECTORS), rng.randint(1, 3)))
    edges = [0] + cuts + [defs.SECTORS]
    runs = list(zip(edges, edges[1:]))
    spans = list(runs)
    for _ in range(rng.randint(0, 3)):
        first, end = rng.choice(runs)
        low = rng.randrange(first, end)
        spans.append((low, rng.randrange(low, end) + 1))
    if rng.random() < ANSWER_ACROSS_RATE:
        index = rng.randrange(len(runs) - 1)
        spans.append((rng.randrange(*runs[index]), rng.randrange(*runs[index + 1]) + 1))
    rng.shuffle(spans)
    return deque(sectors_read(rng, line, first, end) + (rng.choice(ids),) for first, end in spans)


class AnswerTraffic(Traffic):
    """Reads that follow up on each other over a few open lines, writes on IDs 0 to 5, and held answers
    let go in bursts in which a ReadData and a ReadError of one MSHR come together or a cycle apart."""

    def __init__(self, env, policy):
        super().__init__(env, write_ids=ANSWER_WRITE_IDS)
        self.policy = policy
        self.pairs = 0

    async def line_stream(self, count, ids):
        env = self.env
        rng = self.rng
        open_lines = []
        for _ in range(count):
            while len(open_lines) < ANSWER_LINES_OPEN:
                open_lines.append(line_reads(rng, self.next_line, ids))
                self.next_line += 1
            if rng.random() < ANSWER_WRITE_LINE_READS:
                first = rng.randrange(defs.SECTORS)
                read = sectors_read(rng, rng.choice(self.write_lines), first,
                                    rng.randint(first + 1, defs.SECTORS)) + (rng.choice(ids),)
            else:
                plan = rng.choice(open_lines)
                read = plan.popleft()
                if not plan:
                    open_lines.remove(plan)
            address, length, burst, size, arid = read
            env.read(address, length, arid, burst, size)
            self.reads += 1
            while self.reads - env.ar_accepted > ANSWER_AHEAD:
                await env.wait_cycles(1)

    def release_burst(self, sizes=ANSWER_BURSTS, oldest=ANSWER_OLDEST):
        """A random set of held answers, every one held longer than `oldest` cycles, and the held
        requests of the same MSHR as a chosen read. A ReadData and a ReadError of one MSHR among them
        are due in one cycle or adjacent ones. Most bursts fall due at once, the rest spread out."""
        env = self.env
        rng = self.rng
        held = list(env.host.held)
        if not held:
            return 0
        chosen = rng.sample(held, min(len(held), rng.randint(*sizes)))
        picked = {id(request) for request in chosen}
        for request in held:
            if id(request) in picked:
                continue
            if env.cycle - request.cycle > oldest or (not request.write and any(
                    not other.write and other.tag == request.tag and other.line == request.line
                    for other in chosen)):
                chosen.append(request)
                picked.add(id(request))

        # pairs of one MSHR answered both ways
        groups = defaultdict(list)
        for request in chosen:
            if not request.write:
                groups[(request.tag, request.line)].append(request)
        pairs = []
        paired = set()
        for requests in groups.values():
            data = [request for request in requests if not self.policy(request)]
            errors = [request for request in requests if self.policy(request)]
            if data and errors:
                pairs.append((data[0], errors[0]))
                paired.update((id(data[0]), id(errors[0])))
        rest = [request for request in chosen if id(request) not in paired]
        rng.shuffle(rest)
        self.pairs += len(pairs)

        # two cycles ahead, so that no WriteDone falls due in the cycle after its WriteSectors
        start = env.cycle + 2
        dues = []
        if rng.random() < ANSWER_TOGETHER:
            for data, error in pairs:
                dues += [(start, data), (start, error)]
            dues += [(start, request) for request in rest]
        else:
            span = rng.randint(len(chosen) // 4, len(chosen))
            for data, error in pairs:
                due = start + 1 + rng.randint(0, span)
                dues += [(due, data), (due + rng.choice((-1, 0, 1)), error)]
            dues += [(start + rng.randint(0, span), request) for request in rest]
        env.host.release_at(dues)
        return len(chosen)

    async def run_answers(self, reads, ids, writes):
        env = self.env
        env.host.hold_writes = True
        self.releasing = True
        releaser = cocotb.start_soon(self.release_bursts(ANSWER_BURST_GAPS, ANSWER_BURSTS))
        streams = [cocotb.start_soon(self.line_stream(reads, ids)),
                   cocotb.start_soon(self.write_stream(writes, ANSWER_WRITE_CAP, ANSWER_WRITE_GAPS))]
        for stream in streams:
            await stream
        env.host.hold_match = None
        await self.finish(releaser)


def read_verdicts(env, records):
    """Checks each finished read's response against the answers that can have served it: every answer
    of its line begun before its last R beat. A read must fail when every such answer of one of its
    sectors is a ReadError, and must pass when none of them is. Returns the count of each verdict and
    the reads answered wrongly."""
    counts = Counter()
    wrong = []
    for record in records:
        if not record.accepted:
            continue
        line = record.burst.line
        answers = [answer for answer in env.answers[line] if answer.first < record.done_cycle]
        kinds = []
        for sector in defs.mask_sectors(record.burst.sector_mask()):
            kind = {answer.error for answer in answers if answer.request.mask >> sector & 1}
            if not kind:
                wrong.append(f"read {record.number} ID {record.id:#x} of line {line:#x} ended at cycle "
                             f"{record.done_cycle} with no answer of sector {sector} taken before")
            kinds.append(kind)
        failed = {resp for _, resp in record.beats} != {defs.RESP_OKAY}
        what = (f"read {record.number} ID {record.id:#x} addr {record.burst.addr:#x} (sectors "
                f"{record.burst.sector_mask():#04x}, AR at cycle {record.cycle}, last beat at {record.done_cycle})")
        if any(kind == {True} for kind in kinds):
            counts["failed"] += 1
            if not failed:
                wrong.append(f"{what}: OKAY, but a sector was answered only by ReadError")
        elif all(kind == {False} for kind in kinds):
            counts["passed"] += 1
            if any(answer.error for answer in env.answers[line]):
                counts["passed_beside_error"] += 1
            if failed:
                wrong.append(f"{what}: SLVERR, but every sector was answered by ReadData")
        else:
            counts["either"] += 1
    return counts, wrong


def answer_meetings(env):
    """Requests of one MSHR in flight together, those answered both ways, and their ReadData and
    ReadError taken in one cycle or in adjacent cycles."""
    counts = Counter()
    by_mshr = defaultdict(list)
    for request in env.host.log:
        if id(request) in env.answer_of:
            by_mshr[(request.tag, request.line)].append(request)
    for requests in by_mshr.values():
        for index, later in enumerate(requests):
            for earlier in requests[:index]:
                if later.cycle > env.answer_of[id(earlier)].last:
                    continue
                counts["followups_in_flight"] += 1
                data, error = (env.answer_of[id(earlier)], env.answer_of[id(later)])
                if data.error == error.error:
                    continue
                counts["split_mshrs"] += 1
                if data.error:
                    data, error = error, data
                if data.first <= error.first <= data.last:
                    counts["split_same_cycle"] += 1
                elif error.first in (data.first - 1, data.last + 1):
                    counts["split_adjacent_cycles"] += 1
    return counts


def b_waits(records, b_cycles, starts):
    """(wait, write number, ID, start, B cycle) of every write, sorted, each wait counted from its
    WriteDone's start, or from the B before it on its ID when that came later."""
    waits = []
    for awid, writes in records.items():
        previous = None
        for record, cycle in zip(writes, b_cycles[awid]):
            start = starts[record.number] if previous is None else max(starts[record.number], previous)
            waits.append((cycle - start, record.number, awid, start, cycle))
            previous = cycle
    return sorted(waits)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def answers_in_any_order(dut):
    """Four rounds of 800 reads of 16 to 128 bytes on 22 IDs, over six open lines at a time whose reads
    mostly follow up on each other, and 100 writes on IDs 0 to 5 of 48 other lines, which 4% of the reads
    also read. 85% of the read answers and every WriteDone are held and let go in bursts of 4 to 128, in
    which a ReadData and a ReadError of one MSHR fall due in one cycle or a cycle apart. ReadError comes
    at random on 35% of the requests with every error code, and 20% of the WriteDones carry an error.
    The rounds run at a 16-byte granule, at 16 bytes with R ready 80%, at 32 bytes, and at 16 bytes with
    R ready 80% again, with B ready high.

    Every read returns its latest data with OKAY, or SLVERR where a sector of it was answered only by
    ReadError, in per-ID order; every write gets one B in ID order, SLVERR exactly for an erroring
    WriteDone; and s_rsp_ready is high in every cycle out of reset. Every B comes within 64 cycles of its
    WriteDone's first offer on s_rsp, and of the cycle it would have been offered in had every RSP packet
    ahead of it been taken on offer, or of the B before it on its ID when that is later."""
    env = AnswerEnv(dut, watchdog_cycles=5000)
    await env.start()
    watch = WriteDoneWatch(env, follow=True)
    cocotb.start_soon(watch.run())
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    host = env.host
    host.delay = (2, 40)
    host.read_error_codes = ERR_CODES
    host.write_error_codes = ERR_CODES
    host.write_error_match = lambda request: rng.random() < ANSWER_WRITE_ERROR_RATE
    policy = ErrorChoice(rng, ANSWER_ERROR_RATE, WRITE_LINES)
    host.error_match = policy
    traffic = AnswerTraffic(env, policy)
    verdicts = Counter()
    wrong = []
    finished = 0
    for granule, r_pause in ANSWER_ROUNDS:
        env.set_granule(granule)
        env.axi_pauses(r=r_pause)
        host.hold_match = lambda request: rng.random() < ANSWER_HOLD_RATE
        await traffic.run_answers(ANSWER_READS, ANSWER_READ_IDS, ANSWER_WRITES)
        counts, round_wrong = read_verdicts(env, env.model.finished_reads[finished:])
        finished = len(env.model.finished_reads)
        verdicts.update(counts)
        wrong += round_wrong
    meetings = answer_meetings(env)
    model = env.model
    failures = []
    if wrong:
        failures.append(f"{len(wrong)} reads with the wrong response: " + "; ".join(wrong[:4]))

    # B waits, each write paired with its ID's B in AW order
    if watch.b_low:
        raise CheckError(f"B ready low in {len(watch.b_low)} cycles, so the waits measure the master")
    records = defaultdict(list)
    for record in env.write_records:
        records[record.id].append(record)
    for awid, writes in records.items():
        if len(watch.b_cycles[awid]) != len(writes):
            raise CheckError(f"ID {awid}: {len(watch.b_cycles[awid])} B for {len(writes)} writes")
        for record in writes:
            if record.number not in watch.done_taken or record.number not in env.done_due:
                raise CheckError(f"write {record.number} ID {awid}: its WriteDone was not seen due, offered and taken")
    worst = {}
    for name, starts in (("offer", watch.done_offered), ("due", env.done_due)):
        waits = b_waits(records, watch.b_cycles, starts)
        late = [wait for wait in waits if wait[0] > B_WAIT_BOUND]
        worst[name] = waits[-1]
        env.log.info(f"B waits from the WriteDone's {name}: median {waits[len(waits) // 2][0]}, longest "
                     f"{waits[-1][0]} cycles, {len(late)} over {B_WAIT_BOUND}")
        if late:
            wait, number, awid, start, cycle = waits[-1]
            failures.append(f"{len(late)} of {len(waits)} B over {B_WAIT_BOUND} cycles from the WriteDone's {name}, "
                            f"longest write {number} ID {awid}: from cycle {start} to B at {cycle} ({wait} cycles)")
    if env.rsp_low:
        link_up = sum(1 for _, up in env.rsp_low if up)
        failures.append(f"s_rsp_ready low in {len(env.rsp_low)} cycles out of reset ({link_up} with the link up, "
                        f"{env.rsp_low_offered} with s_rsp_valid high), first at cycle {env.rsp_low[0][0]}, where "
                        f"every RSP packet must be taken in the cycle it is offered")

    figures = [f"FIGURE b_wait_longest_answers_in_any_order {worst['offer'][0]} target {B_WAIT_BOUND}",
               f"FIGURE b_wait_from_due_longest_answers_in_any_order {worst['due'][0]} target {B_WAIT_BOUND}",
               f"FIGURE rsp_ready_low_cycles_answers_in_any_order {len(env.rsp_low)} target 0"]
    for line in figures:
        env.log.info(line)
    write_figures(figures)
    env.log.info(f"{model.reads_done} reads ({model.slverr_reads} SLVERR), {model.writes_done} writes "
                 f"({model.slverr_writes} SLVERR); reads that had to fail {verdicts['failed']}, to pass "
                 f"{verdicts['passed']} ({verdicts['passed_beside_error']} on a line with a ReadError), either "
                 f"{verdicts['either']}; {policy.conflicts} requests overlapped answers of both kinds")
    env.log.info(f"longest ReadData run {env.longest_dat_run} beats; ReadError offered inside a run with a "
                 f"WriteDone behind it in {env.errors_in_data_runs} cycles, not taken in "
                 f"{env.errors_held_in_data_runs}")
    env.log.info("answers: " + ", ".join(f"{name} {meetings[name]}" for name in
                                         ("followups_in_flight", "split_mshrs", "split_same_cycle",
                                          "split_adjacent_cycles")) + f"; {traffic.pairs} pairs released")
    env.report([])

    missed = [name for name in ("followups_in_flight", "split_mshrs", "split_same_cycle", "split_adjacent_cycles")
              if not meetings[name]]
    missed += [name for name in ("failed", "passed_beside_error") if not verdicts[name]]
    if not env.errors_in_data_runs:
        missed.append("ReadError inside a ReadData run")
    if not model.slverr_writes or model.slverr_writes == model.writes_done:
        missed.append("writes answered both ways")
    if missed:
        failures.append(f"case not reached: {', '.join(missed)}")
    if failures:
        raise CheckError("; ".join(failures))
    export("answers_in_any_order")
