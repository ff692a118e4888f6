"""GDDR model on the device agent's memory AXI4 master."""

import random
from collections import defaultdict, deque
from dataclasses import dataclass, field

from cocotb.triggers import FallingEdge, ReadOnly

from dv.model import defs
from dv.model.memory import initial_image

BEAT_BYTES = defs.AXI_DATA_BYTES


@dataclass
class MemoryBurst:
    ident: int
    addr: int
    beats: int
    size: int
    ready_cycle: int
    data: list = field(default_factory=list)
    resp: int = defs.RESP_OKAY


class Gddr:
    """AXI4 slave with a fixed latency plus jitter, answering across IDs in any order.

    Contents start as the memory model's initial image of each line, so a line
    nobody wrote reads as the model's first version. Lines in `error_lines`, or
    a random share of bursts at `error_rate`, are answered SLVERR, and an
    erroring write leaves memory unchanged. `write_error_lines` fails writes alone, and
    `fetch_error_lines` fails only reads by the maintenance engine (IDs from 0x80).
    While `write_hold` is set, AW and W are not ready.
    """

    def __init__(self, dut, seed, latency=40, jitter=8, ready_rate=0.8, valid_rate=0.85, prefix="m_axi",
                 reset_name="dev_rst_n"):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed + 41)
        self.latency = latency
        self.jitter = jitter
        self.ready_rate = ready_rate
        self.valid_rate = valid_rate
        self.prefix = prefix
        self.reset_name = reset_name
        self.lines = {}
        self.error_lines = set()
        self.write_error_lines = set()
        self.fetch_error_lines = set()
        self.error_rate = 0.0
        self.write_hold = False
        self.cycle = 0
        self.reads_done = 0
        self.writes_done = 0
        self.read_errors = 0
        self.write_errors = 0
        self.read_log = []
        self.write_log = []
        self.on_read = None
        self.reset()

    def reset(self):
        self.read_queues = defaultdict(deque)
        self.write_addresses = deque()
        self.write_pending = deque()
        self.write_answers = defaultdict(deque)
        self.current_read = None
        self.current_write_answer = None
        self.beat_index = 0

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    # contents

    def line(self, line):
        image = self.lines.get(line)
        if image is None:
            image = bytearray(initial_image(self.seed, line))
            self.lines[line] = image
        return image

    def read_line(self, line):
        return bytes(self.line(line))

    def write_bytes(self, line, written):
        image = self.line(line)
        for offset, value in written.items():
            image[offset] = value

    def fails(self, addr, write=False):
        line = addr >> defs.LINE_SHIFT
        if (line in self.write_error_lines) if write else (line in self.error_lines):
            return True
        return bool(self.error_rate) and self.rng.random() < self.error_rate

    # ports

    def idle_outputs(self):
        for name in ("arready", "awready", "wready", "rvalid", "bvalid"):
            self.signal(name).value = 0
        for name in ("rid", "rdata", "rresp", "rlast", "bid", "bresp"):
            self.signal(name).value = 0

    def delay(self):
        return self.latency + self.rng.randint(0, self.jitter)

    def pick_read(self):
        ready = [queue for queue in self.read_queues.values() if queue and queue[0].ready_cycle <= self.cycle]
        if not ready:
            return None
        return self.rng.choice(ready)[0]

    def pick_write_answer(self):
        ready = [queue for queue in self.write_answers.values() if queue and queue[0].ready_cycle <= self.cycle]
        if not ready:
            return None
        return self.rng.choice(ready)[0]

    async def run(self):
        dut = self.dut
        self.idle_outputs()
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(getattr(dut, self.reset_name).value):
                self.reset()
                self.idle_outputs()
                continue
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        rng = self.rng
        self.signal("arready").value = int(rng.random() < self.ready_rate)
        # the draws are made while writes are held too, so holding them leaves the random sequence alone
        self.signal("awready").value = int(rng.random() < self.ready_rate and not self.write_hold)
        self.signal("wready").value = int(bool(self.write_addresses) and rng.random() < self.ready_rate
                                          and not self.write_hold)

        # a burst, once started, runs to its last beat
        if self.current_read is None and rng.random() < self.valid_rate:
            self.current_read = self.pick_read()
            self.beat_index = 0
        burst = self.current_read
        self.signal("rvalid").value = int(burst is not None)
        if burst is not None:
            self.signal("rid").value = burst.ident
            self.signal("rdata").value = burst.data[self.beat_index]
            self.signal("rresp").value = burst.resp
            self.signal("rlast").value = int(self.beat_index == burst.beats - 1)

        if self.current_write_answer is None and rng.random() < self.valid_rate:
            self.current_write_answer = self.pick_write_answer()
        answer = self.current_write_answer
        self.signal("bvalid").value = int(answer is not None)
        if answer is not None:
            self.signal("bid").value = answer.ident
            self.signal("bresp").value = answer.resp

    def sample(self):
        def value(name):
            return int(self.signal(name).value)

        if value("arvalid") and value("arready"):
            self.take_read(value("arid"), value("araddr"), value("arlen") + 1, value("arsize"))
        if value("awvalid") and value("awready"):
            burst = MemoryBurst(value("awid"), value("awaddr"), value("awlen") + 1, value("awsize"), 0)
            self.write_addresses.append(burst)
        if value("wvalid") and value("wready"):
            self.take_write_beat(value("wdata"), value("wstrb"), value("wlast"))
        if value("rvalid") and value("rready"):
            burst = self.current_read
            self.beat_index += 1
            if self.beat_index == burst.beats:
                self.read_queues[burst.ident].popleft()
                self.current_read = None
                self.reads_done += 1
        if value("bvalid") and value("bready"):
            answer = self.current_write_answer
            self.write_answers[answer.ident].popleft()
            self.current_write_answer = None
            self.writes_done += 1

    def take_read(self, ident, addr, beats, size):
        burst = MemoryBurst(ident, addr, beats, size, self.cycle + self.delay())
        fetch = ident >= defs.MEM_ID_MAINT and (addr >> defs.LINE_SHIFT) in self.fetch_error_lines
        if fetch or self.fails(addr):
            burst.resp = defs.RESP_SLVERR
            self.read_errors += 1
        step = 1 << size
        for beat in range(beats):
            address = addr + beat * step
            line = address >> defs.LINE_SHIFT
            image = self.line(line)
            base = address & (defs.LINE_BYTES - 1) & ~(BEAT_BYTES - 1)
            data = 0 if burst.resp != defs.RESP_OKAY else int.from_bytes(image[base:base + BEAT_BYTES], "little")
            burst.data.append(data)
        self.read_queues[ident].append(burst)
        self.read_log.append((self.cycle, ident, addr, beats))
        if self.on_read:
            self.on_read(self.cycle, ident, addr, beats)

    def take_write_beat(self, wdata, wstrb, wlast):
        burst = self.write_addresses[0]
        address = burst.addr + len(burst.data) * (1 << burst.size)
        burst.data.append((address, wdata, wstrb))
        if len(burst.data) != burst.beats:
            return
        if not wlast:
            raise AssertionError(f"GDDR write ID {burst.ident:#x}: WLAST missing on beat {burst.beats - 1}")
        self.write_addresses.popleft()
        burst.ready_cycle = self.cycle + self.delay()
        if self.fails(burst.addr, write=True):
            burst.resp = defs.RESP_SLVERR
            self.write_errors += 1
        else:
            for address, data, strobes in burst.data:
                line = address >> defs.LINE_SHIFT
                base = address & (defs.LINE_BYTES - 1) & ~(BEAT_BYTES - 1)
                written = {base + lane: (data >> (8 * lane)) & 0xFF
                           for lane in range(BEAT_BYTES) if (strobes >> lane) & 1}
                self.write_bytes(line, written)
                self.write_log.append((self.cycle, line, written))
        self.write_answers[burst.ident].append(burst)

    def idle(self):
        return (not any(self.read_queues.values()) and not self.write_addresses
                and not any(self.write_answers.values()))
