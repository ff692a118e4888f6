"""GPU model with SM L1s on the filter lookup and invalidation ports."""

import random
from collections import deque
from dataclasses import dataclass

from cocotb.triggers import FallingEdge, ReadOnly

from dv.model import defs

LOOKUP_LATENCY_MAX = 8
INVAL_SPAN = (1, 8, 32, 512)


@dataclass
class GpuOp:
    line: int
    write: bool
    offset: int = 0
    data: bytes = b""
    done: bool = False
    path: str = ""


class GpuL1:
    """GPU accesses to GPU memory, asked of the filter first.

    A line answered not held is read or written in GDDR directly and may be
    cached in the write-through L1s until an invalidation of it is
    acknowledged. A line answered host-held goes through ``s_axi``, and later
    accesses to that line wait for its response. An invalidation is
    acknowledged only after every lookup accepted before it has been
    answered, so no fill can follow the acknowledgement.
    """

    def __init__(self, dut, seed, lines=(), lookup_rate=0.05, ready_rate=0.7, ack_delay=(1, 6)):
        self.dut = dut
        self.rng = random.Random(seed + 11)
        self.lines = list(lines)
        self.lookup_rate = lookup_rate
        self.ready_rate = ready_rate
        self.ack_delay = ack_delay
        self.filter = None
        self.clock = lambda: self.cycle
        self.memory = None
        self.gddr = None
        self.axi_read = None
        self.axi_write = None
        self.ops = deque()
        self.cycle = 0
        self.next_id = 0
        self.lookups = 0
        self.held_answers = 0
        self.free_answers = 0
        self.invalidations = 0
        self.page_invalidations = []
        self.l1_hits = 0
        self.direct_reads = 0
        self.direct_writes = 0
        self.link_reads = 0
        self.link_writes = 0
        self.lookups_accepted = 0
        self.lookups_answered = 0
        self.reset()

    def attach(self, filter_model, clock, memory, gddr, axi_read, axi_write):
        self.filter = filter_model
        self.clock = clock
        self.memory = memory
        self.gddr = gddr
        self.axi_read = axi_read
        self.axi_write = axi_write

    def idle_inputs(self):
        self.dut.s_lookup_valid.value = 0
        self.dut.s_lookup_line.value = 0
        self.dut.s_lookup_id.value = 0
        self.dut.m_inval_ready.value = 0
        self.dut.s_inval_ack.value = 0

    def reset(self):
        # Lookups taken before a device reset are never answered. Count them as settled, or every
        # later invalidation would wait for that many further lookups before it is acknowledged.
        self.lookups_answered = self.lookups_accepted
        self.asked = deque()
        self.cached = {}
        self.may_cache = set()
        self.invalidating = {}
        self.acks = deque()
        self.busy = {}
        self.offer = None

    # traffic

    def read(self, line):
        op = GpuOp(line, False)
        self.ops.append(op)
        return op

    def write(self, line, offset, data):
        op = GpuOp(line, True, offset, bytes(data))
        self.ops.append(op)
        return op

    def random_op(self, lines, write_rate=0.3):
        line = self.rng.choice(lines)
        if self.rng.random() < write_rate:
            offset = self.rng.randrange(defs.LINE_BYTES - 16)
            length = self.rng.randint(1, 16)
            return self.write(line, offset, bytes(self.rng.getrandbits(8) for _ in range(length)))
        return self.read(line)

    def idle(self):
        return not self.ops and not self.busy and not self.asked and self.offer is None

    # per cycle

    async def run(self):
        dut = self.dut
        self.idle_inputs()
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.dev_rst_n.value):
                self.reset()
                self.idle_inputs()
                continue
            self.release_lines()
            self.choose_offer()
            dut.s_lookup_valid.value = int(self.offer is not None)
            if self.offer is not None:
                dut.s_lookup_line.value = self.offer[0]
                dut.s_lookup_id.value = self.offer[1]
            dut.m_inval_ready.value = int(self.rng.random() < self.ready_rate)
            ack = bool(self.acks) and self.acks[0][0] <= self.cycle and self.lookups_answered >= self.acks[0][3]
            dut.s_inval_ack.value = int(ack)
            if ack:
                self.acknowledge(self.acks.popleft())
            await ReadOnly()
            self.sample()

    def release_lines(self):
        for line, event in list(self.busy.items()):
            if event != "lookup" and event.is_set():
                del self.busy[line]

    def choose_offer(self):
        if self.offer is not None:
            return
        for index, op in enumerate(self.ops):
            if op.line in self.busy:
                continue
            del self.ops[index]
            if op.line in self.cached and op.line not in self.invalidating:
                self.l1_access(op)
                return
            self.offer = (op.line, self.next_id, op)
            self.busy[op.line] = "lookup"
            break
        else:
            if self.lines and self.rng.random() < self.lookup_rate:
                self.offer = (self.rng.choice(self.lines), self.next_id, None)
        if self.offer is not None:
            self.next_id = (self.next_id + 1) % 256

    def acknowledge(self, entry):
        _, line, size, _ = entry
        for index in range(INVAL_SPAN[size]):
            self.cached.pop(line + index, None)
            self.may_cache.discard(line + index)
            count = self.invalidating.get(line + index, 0) - 1
            if count > 0:
                self.invalidating[line + index] = count
            else:
                self.invalidating.pop(line + index, None)
        self.invalidations += 1

    def sample(self):
        dut = self.dut
        if self.offer is not None and int(dut.s_lookup_ready.value):
            self.asked.append((self.offer[0], self.offer[1], self.cycle, self.offer[2], self.clock()))
            self.lookups_accepted += 1
            self.offer = None
        if int(dut.m_lookup_valid.value):
            self.answer(int(dut.m_lookup_id.value), int(dut.m_lookup_host_held.value))
        if self.asked and self.cycle - self.asked[0][2] > LOOKUP_LATENCY_MAX:
            raise AssertionError(f"lookup of line {self.asked[0][0]:#x} not answered within {LOOKUP_LATENCY_MAX} cycles")
        if int(dut.m_inval_valid.value) and int(dut.m_inval_ready.value):
            line = int(dut.m_inval_line.value)
            size = int(dut.m_inval_size.value)
            span = INVAL_SPAN[size]
            if line % span:
                raise AssertionError(f"invalidation of line {line:#x} size {size} not aligned to its size")
            for index in range(span):
                self.invalidating[line + index] = self.invalidating.get(line + index, 0) + 1
            if size >= defs.INVAL_PAGE_4K:
                self.page_invalidations.append((self.cycle, line, size))
            delay = self.rng.randint(*self.ack_delay)
            self.acks.append((self.cycle + delay, line, size, self.lookups_accepted))

    def answer(self, ident, held):
        if not self.asked:
            raise AssertionError(f"lookup answer id {ident} with none asked")
        line, asked_id, asked_at, op, accepted_cycle = self.asked.popleft()
        self.lookups_answered += 1
        if ident != asked_id:
            raise AssertionError(f"lookup answer id {ident}, expected {asked_id} (answers come in order)")
        if self.cycle - asked_at > LOOKUP_LATENCY_MAX:
            raise AssertionError(f"lookup of line {line:#x} answered after {self.cycle - asked_at} cycles")
        self.lookups += 1
        if held:
            self.held_answers += 1
        else:
            self.free_answers += 1
            if self.filter is not None and self.filter.must_hold(line, accepted_cycle):
                state = "untrusted" if not self.filter.trusted else f"covered since cycle {self.filter.covered_since(line)}"
                raise AssertionError(f"cycle {accepted_cycle}: lookup of line {line:#x} answered not held, "
                                     f"and the filter is {state}")
        if op is None:
            if not held:
                self.may_cache.add(line)
            return
        del self.busy[line]
        if held:
            self.link_access(op)
        else:
            self.direct_access(op)

    # access paths

    def link_access(self, op):
        op.path = "link"
        address = (op.line << defs.LINE_SHIFT) + op.offset
        if op.write:
            self.busy[op.line] = self.axi_write(address, op.data)
            self.link_writes += 1
        else:
            self.busy[op.line] = self.axi_read(op.line << defs.LINE_SHIFT)
            self.link_reads += 1

    def direct_access(self, op):
        op.path = "direct"
        line = op.line
        if op.write:
            self.store(line, op)
            self.direct_writes += 1
        else:
            image = bytes(self.gddr.read_line(line))
            self.check(line, image, "direct GPU read")
            if line not in self.invalidating:
                self.cached[line] = bytearray(image)
            self.direct_reads += 1
        self.may_cache.add(line)
        op.done = True

    def l1_access(self, op):
        op.path = "l1"
        line = op.line
        if op.write:
            self.store(line, op)
        else:
            self.check(line, bytes(self.cached[line]), "L1 hit")
        self.l1_hits += 1
        op.done = True

    def store(self, line, op):
        written = {op.offset + index: value for index, value in enumerate(op.data)}
        self.gddr.write_bytes(line, written)
        self.memory.store(line, written)
        cached = self.cached.get(line)
        if cached is not None:
            for offset, value in written.items():
                cached[offset] = value

    def check(self, line, image, what):
        observed = dict(enumerate(image))
        self.memory.check(self.memory.bound_now(line, include_pending=False), observed,
                          f"cycle {self.cycle}: {what} of line {line:#x}")
