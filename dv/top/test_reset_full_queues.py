"""One agent reset while the other offers packets that its link cannot take for want of credits or replay room."""

from collections import defaultdict

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from env import Loopback
from test_gpu_memory import FILTER_ENTRIES, filter_entries
from test_reset import reset_edge
from test_ring import wait_trusted
from dv.model import defs
from dv.model.flit import Flit, Header, crc_good

TIMEOUT_US = 4000
CHANNELS = ("REQ", "WRT", "SNP", "RSP", "DAT")
TAPS = {"dev": ("device_tx", "device_rx"), "host": ("host_tx", "host_rx")}
FULL_LINE_SLOTS = 1 + defs.SECTORS
# the client's sets at the shipped size, one a cycle, with some margin
CLIENT_CLEAR_CYCLES = 600
# Packets the packer's queue of a channel holds ahead of its source (Rapakivi-C2C architecture, Packer):
# eight headers, or four beats, which is one full-line packet of three beats and the start of the next
PACKER_QUEUE = {"REQ": 8, "WRT": 2, "SNP": 8, "RSP": 8, "DAT": 2}


class CreditTap:
    """Transmit credits of one agent as seen at its PHY taps.

    The peer's INIT on the receive tap loads them, the slots on the transmit
    tap spend them and the credit fields of the peer's sequenced flits return
    them. The agent spends a credit before its flit reaches the tap and takes
    a return after the flit passes the tap, so once nothing has been returned
    for a while the agent holds no more credits than counted here. The flits
    sent and not yet acknowledged are counted the same way. No flit is
    corrupted in these tests, so the one resend check is the sequence number.
    """

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.tx, self.rx = TAPS[side]
        self.credits = [0] * len(CHANNELS)
        self.up = False
        self.next_seq = 0
        self.last_ack = defs.SEQ_MOD - 1
        self.data_channel = None
        self.last_return = [0] * len(CHANNELS)
        self.headers = defaultdict(list)
        self.received = defaultdict(list)
        self.down_cycle = None
        self.at_down = None
        self.unacked_at_down = None
        self.running = True

    @property
    def unacked(self):
        return (self.next_seq - 1 - self.last_ack) % defs.SEQ_MOD

    def arm(self):
        """Record the credits at the next link down, which the peer's INIT with JUST_RESET causes."""
        self.down_cycle = None
        self.at_down = None
        self.unacked_at_down = None

    async def wait_starved(self, channel, need, quiet=100, limit=4000):
        """Wait until the channel has fewer credits than `need` and has had no return for `quiet` cycles."""
        env = self.env
        await env.wait_until(lambda: (self.credits[channel] < need and env.cycle - self.last_return[channel] > quiet),
                             limit, f"{self.side} {CHANNELS[channel]} credits below {need} ({self.credits})")

    def sent(self, opcode, before=None, lines=None):
        return [header for cycle, header in self.headers[opcode]
                if (before is None or cycle < before) and (lines is None or header.line in lines)]

    def taken(self, opcode, lines):
        """Packets of `opcode` for `lines` that arrived on the receive tap."""
        return [header for _, header in self.received[opcode] if header.line in lines]

    async def run(self):
        dut = self.env.dut
        reset = getattr(dut, f"{self.side}_rst_n")
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not reset.value.is_resolvable or not int(reset.value):
                continue
            self.receive(dut)
            self.transmit(dut)

    def receive(self, dut):
        if not int(getattr(dut, f"{self.rx}_valid").value):
            return
        raw = int(getattr(dut, f"{self.rx}_flit").value)
        if not crc_good(raw):
            raise AssertionError(f"cycle {self.env.cycle}: bad CRC at {self.rx} with no error injected")
        flit = Flit.decode(raw)
        word = flit.word
        if word.init:
            if word.just_reset and self.up and self.down_cycle is None:
                self.down_cycle = self.env.cycle
                self.at_down = list(self.credits)
                self.unacked_at_down = self.unacked
            # INITs sent before the peer saw ours may still arrive once the link is up, and load nothing
            if word.just_reset or not self.up:
                sizes = flit.slot(0)
                self.credits = [(sizes >> (16 * channel)) & 0xFFFF for channel in range(len(CHANNELS))]
                self.up = not word.just_reset
            return
        if word.ack_valid:
            self.last_ack = word.ack_seq
        if not word.sequenced:
            return
        self.up = True
        for channel, count in enumerate(word.credits):
            self.credits[channel] += count
            if count:
                self.last_return[channel] = self.env.cycle
        for index, kind in enumerate(word.kinds):
            if kind in defs.HEADER_KINDS:
                header = Header.decode(flit.slot(index))
                self.received[header.opcode].append((self.env.cycle, header))

    def transmit(self, dut):
        if not int(getattr(dut, f"{self.tx}_valid").value):
            return
        flit = Flit.decode(int(getattr(dut, f"{self.tx}_flit").value))
        word = flit.word
        if word.init:
            self.next_seq = 0
            self.last_ack = defs.SEQ_MOD - 1
            self.data_channel = None
            return
        if not word.sequenced or word.seq != self.next_seq:
            return
        self.next_seq = (self.next_seq + 1) % defs.SEQ_MOD
        for index, kind in enumerate(word.kinds):
            if kind == defs.KIND_EMPTY:
                continue
            if kind == defs.KIND_DATA:
                self.credits[self.data_channel] -= 1
                continue
            channel = defs.CHANNEL_OF_KIND[kind]
            self.credits[channel] -= 1
            header = Header.decode(flit.slot(index))
            self.headers[header.opcode].append((self.env.cycle, header))
            if kind in defs.DATA_PACKET_KINDS:
                self.data_channel = channel


async def start(dut, side, **options):
    """The loopback top with a credit tap on one agent, counting from the first INIT."""
    env = Loopback(dut, **options)
    tap = CreditTap(env, side)
    cocotb.start_soon(tap.run())
    await env.start()
    assert filter_entries(dut) == FILTER_ENTRIES, f"top built with {filter_entries(dut)} filter entries"
    await wait_trusted(env)
    return env, tap


async def wait_link_down(env, tap, limit=400):
    await env.wait_until(lambda: tap.down_cycle is not None, limit, f"the peer's INIT at {tap.rx}")
    return tap.at_down


def check_starved(tap, channel, need, waiting, what, replay_full=False):
    """At the survivor's link down the channel held fewer credits than its next packet needs or, with
    `replay_full`, the replay buffer was full, and more of its packets waited than the packer's queue
    holds, so its source was offering one. Returns the credits left."""
    left = tap.at_down[CHANNELS.index(channel)]
    stopped = tap.unacked_at_down >= defs.REPLAY_DEPTH if replay_full else left < need
    assert stopped and waiting > PACKER_QUEUE[channel], \
        (f"{what}: {left} {channel} credits and {tap.unacked_at_down} flits unacknowledged at the link down in "
         f"cycle {tap.down_cycle} with {waiting} packets waiting, so the channel's source was not held (a "
         f"packet needs {need} credits)")
    return left


def poison_lines(env, lines):
    """Mark CPU lines poisoned at the home, as a host-agent reset leaves the lines the client owned, so the
    home answers the client's reads of them with an error Comp."""
    for line in lines:
        env.home.entry(line).poisoned = True
        env.memory.poison(line)


async def clean_traffic_after(env, base):
    """Writes and reads of lines that no reset touched all succeed."""
    lines = env.cpu_lines(24, base=base)
    failed_reads, failed_writes = env.failed_reads(), env.gpu.slverr_writes
    for line in lines[:8]:
        env.write((line << defs.LINE_SHIFT) + 16, bytes(env.rng.getrandbits(8) for _ in range(48)))
    for line in lines:
        env.read(line << defs.LINE_SHIFT, 2, 6)
    await env.drain(limit=40000)
    assert env.failed_reads() == failed_reads, "SLVERR on a read after the link came back up"
    assert env.gpu.slverr_writes == failed_writes, "SLVERR on a write after the link came back up"


# Device agent waits on REQ and WRT

async def fill_host_request_buffers(env, tap, reads, writes):
    """With the home giving no m_fab_req credit, GPU reads and then full-line writes of CPU memory are
    offered until the device has no REQ credit and too few WRT credits for a write. Returns the reads."""
    req, wrt = CHANNELS.index("REQ"), CHANNELS.index("WRT")
    handles = []
    for line in reads:
        handles.append((line, 0, env.read(line << defs.LINE_SHIFT, 1, 4)))
    for sector in range(1, 4):
        await env.wait_cycles(60)
        for line in reads:
            handles.append((line, sector, env.read((line << defs.LINE_SHIFT) + 16 * sector, 1, 4)))
    await tap.wait_starved(req, 1)
    for line in writes:
        env.write(line << defs.LINE_SHIFT, bytes(env.rng.getrandbits(8) for _ in range(defs.LINE_BYTES)))
    await tap.wait_starved(wrt, FULL_LINE_SLOTS)
    return handles


def unsent_sectors(tap, handles):
    """Sectors of the reads that no ReadSectors sent before the link down asks for."""
    asked = defaultdict(int)
    for header in tap.sent(defs.OP_READ_SECTORS, before=tap.down_cycle):
        asked[header.line] |= header.mask
    return sum(1 for line, sector, _ in handles if not (asked[line] >> sector) & 1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_reset_with_device_queues_full(dut):
    """The home stops returning m_fab_req credits, so the client's misses stay in the host agent and the
    host stops taking ReadSectors and WriteSectors from its receive buffers. GPU reads and full-line
    writes of CPU memory keep the device agent offering both channels with no credit left, and the host
    agent is reset alone at a sweep of cycles after the last credit went. Every read whose ReadSectors
    never reached the home must get SLVERR, writes complete with OKAY or SLVERR, no checker fires, and
    reads and writes after bring-up succeed."""
    env, tap = await start(dut, "dev", watchdog_cycles=20000)

    served = set()
    take = env.home.on_req

    def on_req(req):
        served.add(req.line)
        take(req)

    env.home.on_req = on_req
    rounds = []
    cleared = CLIENT_CLEAR_CYCLES
    for index, (offset, hold) in enumerate(((0, 1), (3, 2), (40, 12))):
        # the client serves nothing until it has cleared its sets after the host's reset
        await env.wait_until(lambda: env.cycle > cleared, 1000, "the client's clear")
        base = 0x10000 + 0x1000 * index
        reads = env.cpu_lines(150, base=base)
        writes = env.cpu_lines(80, base=base + 0x400)
        env.fabric.channel_hold["req"] = 1.0
        handles = await fill_host_request_buffers(env, tap, reads, writes)
        starved = env.cycle
        await env.wait_cycles(offset)
        tap.arm()
        await reset_edge(env, "host", 0)
        del env.fabric.channel_hold["req"]
        await env.wait_cycles(hold)
        await reset_edge(env, "host", 1)
        await wait_link_down(env, tap)
        cleared = env.cycle + CLIENT_CLEAR_CYCLES

        left_req = check_starved(tap, "REQ", 1, unsent_sectors(tap, handles), f"round {index}")
        written = {header.line for header in tap.sent(defs.OP_WRITE_SECTORS, before=tap.down_cycle, lines=writes)}
        left_wrt = check_starved(tap, "WRT", FULL_LINE_SLOTS, len(writes) - len(written), f"round {index}")
        await env.wait_link_up()
        await env.drain(limit=40000)
        wrong = [(hex(line), sector) for line, sector, handle in handles
                 if line not in served and handle.data.resp == defs.RESP_OKAY]
        assert not wrong, f"round {index}: OKAY for reads whose ReadSectors never reached the home: {wrong[:6]}"
        failed = sum(1 for line, _, handle in handles if handle.data.resp != defs.RESP_OKAY)
        rounds.append((starved, offset, hold, tap.down_cycle, left_req, left_wrt, failed, len(written)))
        await env.wait_until(lambda: not env.home.comp_acks and env.sched.idle(), 12000, "the home idle")
    dut._log.info(f"starved, offset, hold, link down, REQ and WRT credits left, failed reads, writes sent: {rounds}")
    await clean_traffic_after(env, 0x18000)
    await env.settle()
    env.check_link_quiet()
    env.filter.check_quiet()
    env.finish("host_reset_with_device_queues_full")


# Device agent waits on DAT

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_reset_with_device_answers_waiting(dut):
    """CPU loads of 96 GPU-memory lines reach the device as MemRead while GPU memory takes no request, so
    the handler holds them all. The host agent is then reset, and GPU memory answers during the reset.
    The device agent still sees the link up and sends MemReadData until it has too few DAT credits for
    another, and the host's reset ends at a sweep of cycles after that. The answers left at the device
    are dropped at its link down, the home's MemRd are sent again after bring-up, every load returns
    data, and no checker fires."""
    env, tap = await start(dut, "dev", watchdog_cycles=20000)
    cpus = [cpu.name for cpu in env.home.cpus]
    dat = CHANNELS.index("DAT")
    rounds = []
    for index, offset in enumerate((0, 2, 9)):
        lines = env.gpu_lines(96, base=0x2000 + 0x400 * index)
        env.gddr.ready_rate = 0.0
        results = []
        loads = [env.home.cpu_read(cpus[number % len(cpus)], line, results) for number, line in enumerate(lines)]
        await env.wait_until(lambda: len(tap.taken(defs.OP_MEM_READ, lines)) == len(lines), 4000,
                             "every MemRead at the device")
        await env.wait_cycles(100)

        tap.arm()
        await reset_edge(env, "host", 0)
        held = env.cycle
        env.gddr.ready_rate = 1.0
        answered = env.gddr.reads_done

        def waiting():
            return env.gddr.reads_done - answered - len(tap.sent(defs.OP_MEM_READ_DATA, lines=lines))

        await env.wait_until(lambda: tap.credits[dat] < FULL_LINE_SLOTS and waiting() > 0, 2000,
                             "MemReadData waiting for DAT credits")
        starved = env.cycle
        await env.wait_cycles(offset)
        await reset_edge(env, "host", 1)
        await wait_link_down(env, tap)
        left = check_starved(tap, "DAT", FULL_LINE_SLOTS, waiting(), f"round {index}")
        rounds.append((held, starved, offset, tap.down_cycle, left, waiting()))

        await env.wait_link_up()
        await env.wait_until(lambda: all(load.fired for load in loads), 30000, "every CPU load")
        assert all(result is not None for result in results), f"round {index}: a CPU load got no data"
    dut._log.info(f"host reset, starved, offset, link down, DAT credits left, MemReadData waiting: {rounds}")
    await clean_traffic_after(env, 0x18000)
    await env.settle()
    env.check_link_quiet()
    env.filter.check_quiet()
    env.finish("host_reset_with_device_answers_waiting")


# Device agent waits on RSP

async def gpu_stream(env, base, reads, writes):
    """Single-sector reads and full-line writes of CPU memory, one read every cycle."""
    lines = env.cpu_lines(reads + writes, base=base)
    for number, line in enumerate(lines[:reads]):
        env.read(line << defs.LINE_SHIFT, 1, 4)
        if number % (reads // writes) == 0 and writes:
            target = lines[reads + number // (reads // writes) % writes]
            env.write(target << defs.LINE_SHIFT, bytes(env.rng.getrandbits(8) for _ in range(defs.LINE_BYTES)))
        await env.wait_cycles(1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_reset_with_write_dones_waiting(dut):
    """CPUs claim, store and evict 16 GPU-memory lines, so MemWrite reaches the device while GPU memory
    takes no write. The host agent is then reset, and GPU reads and writes of CPU memory keep the device
    sending ReadSectors and WriteSectors until 192 flits wait for an acknowledgement and its replay
    buffer is full. GPU memory then finishes the writes, so the MemWriteDone answers wait behind the
    full replay buffer, and the host's reset ends at a sweep of cycles after that. The device drops the
    answers at its link down, the home poisons the lines of the lost posted writes, no checker fires,
    and reads and writes after bring-up succeed.

    The 256 RSP credits cannot run out here, because the host agent's proxy has 128 tags, so a full
    replay buffer is the one way to hold the device's RSP channel at a link down.
    """
    env, tap = await start(dut, "dev", watchdog_cycles=20000)
    cpus = [cpu.name for cpu in env.home.cpus]
    rounds = []
    for index, offset in enumerate((0, 3)):
        lines = env.gpu_lines(16, base=0x3000 + 0x400 * index)
        stores = [env.home.cpu_store_line(cpus[number % len(cpus)], line) for number, line in enumerate(lines)]
        await env.wait_until(lambda: all(store.fired for store in stores), 20000, "every CPU claim and store")
        env.gddr.ready_rate = 0.0
        evictions = [env.home.cpu_flush(cpus[number % len(cpus)], line) for number, line in enumerate(lines)]
        await env.wait_until(lambda: all(eviction.fired for eviction in evictions), 20000, "MemWrAccept of every eviction")
        await env.wait_until(lambda: len(tap.taken(defs.OP_MEM_WRITE, lines)) == len(lines), 4000,
                             "every MemWrite at the device")
        await env.wait_cycles(100)

        tap.arm()
        await reset_edge(env, "host", 0)
        held = env.cycle
        stream = cocotb.start_soon(gpu_stream(env, 0x20000 + 0x400 * index, 200, 30))
        await env.wait_until(lambda: tap.unacked >= defs.REPLAY_DEPTH, 2000, f"the device's replay buffer full "
                             f"({tap.unacked} flits unacknowledged, credits {tap.credits})")
        full = env.cycle
        env.gddr.ready_rate = 1.0
        written = env.gddr.writes_done

        def waiting():
            return env.gddr.writes_done - written - len(tap.sent(defs.OP_MEM_WRITE_DONE, lines=lines))

        await env.wait_until(lambda: env.gddr.writes_done - written == len(lines), 2000, "every GDDR write")
        await env.wait_cycles(offset)
        await reset_edge(env, "host", 1)
        await wait_link_down(env, tap)
        left = check_starved(tap, "RSP", 1, waiting(), f"round {index}", replay_full=True)
        rounds.append((held, full, offset, tap.down_cycle, left, tap.unacked_at_down, waiting()))

        await env.wait_link_up()
        await stream
        await env.drain(limit=40000)
        await env.wait_until(lambda: env.sched.idle() and env.home.proxy_idle(), 12000, "the home idle")
        for line in lines:
            assert env.home.entry(line).poisoned, f"round {index}: line {line:#x} of a lost posted write not poisoned"
    dut._log.info(f"host reset, replay buffer full, offset, link down, RSP credits left, flits unacknowledged, "
                  f"MemWriteDone waiting: {rounds}")
    await clean_traffic_after(env, 0x18000)
    await env.settle()
    env.check_link_quiet()
    env.filter.check_quiet()
    env.finish("host_reset_with_write_dones_waiting")


# Host agent waits on DAT and RSP

async def wait_quiet(env, count, what, quiet=150, limit=4000):
    """Wait until `count()` has not changed for `quiet` cycles."""
    last = [count(), env.cycle]

    def settled():
        now = count()
        if now != last[0]:
            last[:] = [now, env.cycle]
        return env.cycle - last[1] > quiet

    await env.wait_until(settled, limit, what)
    return last[0]


async def host_answers_round(env, tap, index, channel, offset, proxy_loads=0):
    """One device reset with ReadData (DAT) or ReadError (RSP) waiting at the host, and with
    `proxy_loads` CPU loads of GPU memory whose MemRead wait as well. Returns the round's figures."""
    dut = env.dut
    cpus = [cpu.name for cpu in env.home.cpus]
    await env.wait_until(lambda: env.cycle > CLIENT_CLEAR_CYCLES, 1000, "the client's clear")
    lines = env.cpu_lines(64 if channel == "DAT" else 48, base=0x10000 + 0x400 * index)
    env.fabric.send_gap_rate = 1.0
    if channel == "DAT":
        opcode, need = defs.OP_READ_DATA, FULL_LINE_SLOTS
        for line in lines:
            env.read(line << defs.LINE_SHIFT, 2, 6)
    else:
        opcode, need = defs.OP_READ_ERROR, 1
        poison_lines(env, lines)
        for sector in range(defs.SECTORS):
            for line in lines:
                env.read((line << defs.LINE_SHIFT) + 16 * sector, 1, 4)
            await env.wait_cycles(40)
    asked = await wait_quiet(env, lambda: len(tap.taken(defs.OP_READ_SECTORS, lines)), "ReadSectors reaching the host")

    def waiting():
        return len(tap.taken(defs.OP_READ_SECTORS, lines)) - len(tap.sent(opcode, lines=lines))

    def stopped():
        if channel == "DAT":
            return tap.credits[CHANNELS.index("DAT")] < need
        return tap.unacked >= defs.REPLAY_DEPTH

    tap.arm()
    await reset_edge(env, "dev", 0)
    held = env.cycle
    env.fabric.send_gap_rate = 0.1
    await env.wait_until(lambda: stopped() and waiting() > 0, 3000,
                         f"answers waiting for {channel} ({tap.credits}, {tap.unacked} unacknowledged)")
    starved = env.cycle

    # CPU loads whose MemRead the proxy offers to the stopped link
    results, proxy_lines = [], env.gpu_lines(proxy_loads, base=0x5000 + 0x10 * index)
    loads = [env.home.cpu_read(cpus[number % len(cpus)], line, results) for number, line in enumerate(proxy_lines)]
    if loads:
        await env.wait_until(lambda: sum(1 for request in env.home.proxy.values()
                                         if request.line in proxy_lines and request.sent) == len(proxy_lines),
                             400, "the proxy taking every MemRd")
        await env.wait_cycles(20)

    def reads_waiting():
        return len(proxy_lines) - len(tap.sent(defs.OP_MEM_READ, lines=proxy_lines))

    dut._log.info(f"round {index} ({channel}): device reset from cycle {held}, stopped in cycle {starved}, "
                  f"{waiting()} answers and {reads_waiting()} MemRead waiting in cycle {env.cycle}, "
                  f"{tap.unacked} flits unacknowledged, credits {tap.credits}")
    await env.wait_cycles(offset)
    await reset_edge(env, "dev", 1)
    await wait_link_down(env, tap)
    left = check_starved(tap, channel, need, waiting(), f"round {index}", replay_full=channel == "RSP")
    if loads:
        check_starved(tap, "REQ", 1, reads_waiting(), f"round {index}", replay_full=True)
    figures = (channel, asked, held, starved, offset, tap.down_cycle, left, tap.unacked_at_down, waiting())

    await env.wait_link_up()
    await env.wait_until(lambda: env.filter.trusted, 20000, "DeviceFlushDone after the device reset")
    await env.wait_until(lambda: not env.home.comp_acks and env.sched.idle(), 12000,
                         "CompAck of every orphaned client miss")
    await env.wait_until(lambda: all(load.fired for load in loads), 20000, "every CPU load")
    assert all(result is not None for result in results), f"round {index}: a CPU load got no data"
    for line in lines:
        env.home.unpoison(line)
    return figures


async def finish_host_rounds(env, name):
    await clean_traffic_after(env, 0x18000)
    await env.settle()
    env.check_link_quiet()
    env.filter.check_quiet()
    env.finish(name)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_with_host_answers_waiting(dut):
    """The home holds every answer to the host agent while GPU reads reach the client, either full-line
    reads of 64 CPU lines (ReadData on DAT) or 16-byte reads of each sector of 48 lines that the home
    answers with an error Comp (ReadError on RSP). The device agent is then reset and the home lets its
    answers go. The host agent still sees the link up and sends ReadData until it has too few DAT
    credits for the next, or ReadError until its replay buffer is full, and the device's reset ends at a
    sweep of cycles after that. The orphaned misses finish at the home, DeviceFlushDone arrives, no
    checker fires, and reads and writes after bring-up succeed.

    The host sends about one ReadError a flit, so 192 flits fill its replay buffer, which no
    acknowledgement empties while the device is in reset, long before the 256 RSP credits run out.
    The two kinds are not mixed in one round, because a ReadData that has no credit holds back the
    ReadError behind it.
    """
    env, tap = await start(dut, "host", watchdog_cycles=20000)
    rounds = []
    for index, (channel, offset) in enumerate((("DAT", 0), ("RSP", 0), ("DAT", 5), ("RSP", 3))):
        rounds.append(await host_answers_round(env, tap, index, channel, offset))
    dut._log.info(f"channel, ReadSectors at the host, device reset, stopped, offset, link down, credits left, "
                  f"flits unacknowledged, answers waiting: {rounds}")
    await finish_host_rounds(env, "device_reset_with_host_answers_waiting")


# Last in the file, because a checker that fires ends the simulation and the tests after it would not run

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_with_proxy_reads_waiting(dut):
    """As the ReadError rounds above, with the host's replay buffer full, CPU loads of twelve GPU-memory
    lines make the proxy offer MemRead on REQ to a packer queue that cannot drain, and the device's reset
    ends at a sweep of cycles after that. The proxy sends its MemRead again after bring-up and every load
    returns data. No checker may fire, since only a receive channel's valid may fall without a transfer
    at a link down."""
    env, tap = await start(dut, "host", watchdog_cycles=20000)
    rounds = []
    for index, offset in enumerate((0, 1, 4)):
        rounds.append(await host_answers_round(env, tap, index, "RSP", offset, proxy_loads=12))
    dut._log.info(f"channel, ReadSectors at the host, device reset, stopped, offset, link down, credits left, "
                  f"flits unacknowledged, answers waiting: {rounds}")
    await finish_host_rounds(env, "device_reset_with_proxy_reads_waiting")
