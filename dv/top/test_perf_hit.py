"""Target (c) at the top: client-cache hits timed at the host PHY, and what snoops cost them."""

import os
from collections import defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb_coverage.coverage import CoverPoint, coverage_section

from env import Loopback
from dv.fabric.home import CLIENT, I
from dv.model import defs
from dv.model.flit import Flit, Header, crc_good

TIMEOUT_US = 600
HIT_LATENCY_TARGET = 12
SNOOP_COST_TARGET = 15
SNOOP_INTERVAL = 8

HIT_BASE = 0xC0000
HIT_LINES = [HIT_BASE + index for index in range(64)]
# snooped lines sit in other sets than the hit lines
SNOOP_LINES = [HIT_BASE + 256 + index for index in range(16)]
SINGLE_HITS = 32
STREAM_HITS = 480
WINDOW_SKIP = 80

LATENCY_BINS = list(range(0, HIT_LATENCY_TARGET + 1)) + ["over"]

hit_cover = coverage_section(
    CoverPoint("top.hit.latency", xf=lambda phase, latency: latency if latency <= HIT_LATENCY_TARGET else "over",
               bins=LATENCY_BINS),
    CoverPoint("top.hit.phase", xf=lambda phase, latency: phase, bins=["single", "stream", "stream_snooped"]),
)


@hit_cover
def sample_hit(phase, latency):
    pass


class TestbenchError(AssertionError):
    pass


class HostPhyProbe:
    """Pairs each ReadSectors entering the host PHY port with its ReadData leaving it.

    A request is keyed by tag and mask, because follow-ups of one device MSHR
    share its tag with disjoint masks. No errors are injected here, so every
    flit must arrive with a good CRC and in sequence.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.phase = None
        self.requests = defaultdict(deque)
        self.latencies = defaultdict(list)
        self.answer_cycles = defaultdict(list)
        self.next_seq = {"rx": None, "tx": None}
        self.errors = []

    def outstanding(self):
        return sum(len(queue) for queue in self.requests.values())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.host_rst_n.value) or not int(dut.dev_rst_n.value):
                continue
            if int(dut.host_rx_valid.value):
                self.take("rx", int(dut.host_rx_flit.value))
            if int(dut.host_tx_valid.value):
                self.take("tx", int(dut.host_tx_flit.value))

    def take(self, side, raw):
        flit = Flit.decode(raw)
        word = flit.word
        if word.init or not word.sequenced:
            return
        if not crc_good(raw):
            raise TestbenchError(f"cycle {self.cycle}: {side} flit with a bad CRC and no error injected")
        expected = self.next_seq[side]
        if expected is not None and word.seq != expected:
            raise TestbenchError(f"cycle {self.cycle}: {side} flit SEQ {word.seq}, expected {expected}")
        self.next_seq[side] = (word.seq + 1) % 256
        for index, kind in enumerate(word.kinds):
            if kind not in defs.HEADER_KINDS:
                continue
            header = Header.decode(flit.slot(index))
            if side == "rx" and kind == defs.KIND_REQ and header.opcode == defs.OP_READ_SECTORS:
                self.requests[(header.tag, header.mask)].append(self.cycle)
            elif side == "tx" and kind == defs.KIND_DAT and header.opcode == defs.OP_READ_DATA:
                self.answer(header)
            elif side == "tx" and header.opcode == defs.OP_READ_ERROR:
                raise TestbenchError(f"cycle {self.cycle}: ReadError tag {header.tag:#x} for a hit")

    def answer(self, header):
        queue = self.requests.get((header.tag, header.mask))
        if not queue:
            raise TestbenchError(f"cycle {self.cycle}: ReadData tag {header.tag:#x} mask {header.mask:#04x} "
                                 "with no ReadSectors seen at the host input")
        latency = self.cycle - queue.popleft()
        if self.phase is not None:
            self.latencies[self.phase].append(latency)
            self.answer_cycles[self.phase].append(self.cycle)
            sample_hit(self.phase, latency)


def figure(dut, name, value, target):
    line = f"FIGURE {name} {value} target {target}"
    print(line, flush=True)
    dut._log.info(line)
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    with open(folder / "figures.txt", "a") as handle:
        handle.write(line + "\n")


def client_requests(env):
    """Requests the host agent has made of the home, which a hit never adds to."""
    return sum(env.home.stats[f"req_op{op}"] for op in (defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE))


def snooper(env, running, counts):
    """SnpShared to the snooped lines in turn, one every SNOOP_INTERVAL cycles.

    The home gives these lines to no one else, so the snoop is issued straight
    from its snoop path, and a line still being snooped is skipped that round.
    """
    home = env.home
    busy = set()

    def one(line):
        busy.add(line)
        state, dirty = yield from home._snoop_client(line, False)
        entry = home.entry(line)
        if state == I:
            entry.holders.pop(CLIENT, None)
        else:
            entry.holders[CLIENT] = state
        home._merge(line, dirty, "client snoop")
        busy.discard(line)
        counts["answered"] += 1

    turn = 0
    while running["on"]:
        for step in range(len(SNOOP_LINES)):
            line = SNOOP_LINES[(turn + step) % len(SNOOP_LINES)]
            if line not in busy:
                turn = (turn + step + 1) % len(SNOOP_LINES)
                counts["issued"] += 1
                env.sched.spawn(one(line))
                break
        yield SNOOP_INTERVAL


async def wait_answers(env, probe, phase, count, limit=20000):
    start = probe.cycle
    while len(probe.latencies[phase]) < count:
        if probe.cycle - start > limit:
            raise TestbenchError(f"{phase}: {len(probe.latencies[phase])} of {count} hits answered after {limit} cycles")
        await env.wait_cycles(4)


async def hit_stream(env, probe, phase, first, snoops):
    """Offers STREAM_HITS single-sector hits at once; returns answers per cycle in the middle window."""
    counts = {"issued": 0, "answered": 0}
    running = {"on": snoops}
    if snoops:
        env.sched.spawn(snooper(env, running, counts))
    probe.phase = phase
    for index in range(first, first + STREAM_HITS):
        line = HIT_LINES[index % len(HIT_LINES)]
        sector = (index // len(HIT_LINES)) % 8
        env.read((line << defs.LINE_SHIFT) + 16 * sector, 1, 4)
    await wait_answers(env, probe, phase, STREAM_HITS)
    running["on"] = False
    await env.drain()
    probe.phase = None
    cycles = probe.answer_cycles[phase]
    span = cycles[-WINDOW_SKIP - 1] - cycles[WINDOW_SKIP]
    rate = (len(cycles) - 2 * WINDOW_SKIP - 1) / max(span, 1)
    return rate, counts, span


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_hit_latency(dut):
    """Single hits into an idle host, then streams of hits with and without snoops."""
    env = Loopback(dut, backpressure=0, ddr_latency=20, to_host_delay=4, to_device_delay=4, fabric_hold=0.0)
    env.home.extra_sector_rate = 0.0
    env.fabric.send_gap_rate = 0.0
    probe = HostPhyProbe(dut)
    await env.start()
    cocotb.start_soon(probe.run())
    await env.set_granule(0)
    failures = []

    # warm the hit and snoop lines
    for line in HIT_LINES + SNOOP_LINES:
        env.read(line << defs.LINE_SHIFT, 2, 6)
    await env.drain()
    await env.wait_cycles(16)
    if probe.outstanding():
        raise TestbenchError(f"{probe.outstanding()} ReadSectors unanswered after warming")
    requests_before = client_requests(env)

    # one hit at a time into an idle link
    probe.phase = "single"
    for index in range(SINGLE_HITS):
        line = HIT_LINES[(5 * index) % len(HIT_LINES)]
        sector = index % 8
        env.read((line << defs.LINE_SHIFT) + 16 * sector, 1, 4)
        await env.drain()
        await env.wait_cycles(12)
    probe.phase = None
    single = probe.latencies["single"]
    if len(single) != SINGLE_HITS:
        raise TestbenchError(f"{len(single)} single hits timed, {SINGLE_HITS} issued")
    dut._log.info(f"single hits: latency {min(single)} to {max(single)} cycles")

    # streams back to back, without and with snoops
    quiet, _, quiet_span = await hit_stream(env, probe, "stream", 0, snoops=False)
    snooped, counts, snooped_span = await hit_stream(env, probe, "stream_snooped", STREAM_HITS, snoops=True)
    stream = probe.latencies["stream"]
    stream_snooped = probe.latencies["stream_snooped"]
    dut._log.info(f"stream: {quiet:.3f} hits a cycle over {quiet_span} cycles, latency {min(stream)} to "
                  f"{max(stream)}")
    dut._log.info(f"stream with snoops: {snooped:.3f} hits a cycle over {snooped_span} cycles, latency "
                  f"{min(stream_snooped)} to {max(stream_snooped)}; snoops issued {counts['issued']}, "
                  f"answered {counts['answered']}")

    if client_requests(env) != requests_before:
        failures.append(f"the client asked the home {client_requests(env) - requests_before} times during the hits")

    worst = max(single + stream)
    figure(dut, "host_hit_latency_cycles", worst, HIT_LATENCY_TARGET)
    if worst > HIT_LATENCY_TARGET:
        failures.append(f"hit latency {worst} cycles at the host PHY (single worst {max(single)}, "
                        f"stream worst {max(stream)}), target {HIT_LATENCY_TARGET}")

    cost = round(100.0 * (quiet - snooped) / quiet, 1)
    figure(dut, "top_snoop_hit_cost_percent", cost, SNOOP_COST_TARGET)
    if counts["issued"] < snooped_span // SNOOP_INTERVAL:
        failures.append(f"only {counts['issued']} snoops over a {snooped_span}-cycle stream")
    if cost > SNOOP_COST_TARGET:
        failures.append(f"snoops at one per {SNOOP_INTERVAL} cycles cost {cost}% of hit throughput, "
                        f"target {SNOOP_COST_TARGET}%")

    env.finish("perf_hit")
    assert not failures, "; ".join(failures)
