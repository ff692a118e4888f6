"""GPU L1 models on the filter lookup and invalidation ports."""

import random
from collections import deque

from cocotb.triggers import FallingEdge, ReadOnly

LOOKUP_LATENCY_MAX = 8


class GpuL1:
    """Write-through L1s that ask the filter before caching a GPU-memory line.

    A line answered host-held is never cached; a line answered not held is
    cached until an invalidation of it is acknowledged. Every lookup must be
    answered in order within eight cycles.
    """

    def __init__(self, dut, seed, lines, lookup_rate=0.05, ready_rate=0.7, ack_delay=(1, 6), always_held=False):
        self.dut = dut
        self.rng = random.Random(seed + 11)
        self.lines = list(lines)
        self.lookup_rate = lookup_rate
        self.ready_rate = ready_rate
        self.ack_delay = ack_delay
        self.always_held = always_held
        self.asked = deque()
        self.cached = set()
        self.acks = deque()
        self.next_id = 0
        self.cycle = 0
        self.offer = None
        self.lookups = 0
        self.held_answers = 0
        self.invalidations = 0

    def idle_inputs(self):
        self.dut.s_lookup_valid.value = 0
        self.dut.s_lookup_line.value = 0
        self.dut.s_lookup_id.value = 0
        self.dut.m_inval_ready.value = 0
        self.dut.s_inval_ack.value = 0

    def reset(self):
        self.asked.clear()
        self.cached.clear()
        self.acks.clear()
        self.offer = None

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
            if self.offer is None and self.lines and self.rng.random() < self.lookup_rate:
                self.offer = (self.rng.choice(self.lines), self.next_id)
                self.next_id = (self.next_id + 1) % 256
            dut.s_lookup_valid.value = int(self.offer is not None)
            if self.offer is not None:
                dut.s_lookup_line.value = self.offer[0]
                dut.s_lookup_id.value = self.offer[1]
            dut.m_inval_ready.value = int(self.rng.random() < self.ready_rate)
            ack = bool(self.acks) and self.acks[0][0] <= self.cycle
            dut.s_inval_ack.value = int(ack)
            if ack:
                _, line, size = self.acks.popleft()
                span = (1, 8, 32, 512)[size]
                for index in range(span):
                    self.cached.discard(line + index)
                self.invalidations += 1
            await ReadOnly()
            if self.offer is not None and int(dut.s_lookup_ready.value):
                self.asked.append((self.offer[0], self.offer[1], self.cycle))
                self.offer = None
            if int(dut.m_lookup_valid.value):
                if not self.asked:
                    raise AssertionError(f"lookup answer id {int(dut.m_lookup_id.value)} with none asked")
                line, ident, asked_at = self.asked.popleft()
                if int(dut.m_lookup_id.value) != ident:
                    raise AssertionError(f"lookup answer id {int(dut.m_lookup_id.value)}, expected {ident} (answers come in order)")
                if self.cycle - asked_at > LOOKUP_LATENCY_MAX:
                    raise AssertionError(f"lookup of line {line:#x} answered after {self.cycle - asked_at} cycles")
                self.lookups += 1
                if int(dut.m_lookup_host_held.value):
                    self.held_answers += 1
                elif self.always_held:
                    raise AssertionError(f"lookup of line {line:#x} answered not held, where every lookup "
                                         f"must answer host-held")
                else:
                    self.cached.add(line)
            if self.asked and self.cycle - self.asked[0][2] > LOOKUP_LATENCY_MAX:
                raise AssertionError(f"lookup of line {self.asked[0][0]:#x} not answered within {LOOKUP_LATENCY_MAX} cycles")
            if int(dut.m_inval_valid.value) and int(dut.m_inval_ready.value):
                delay = self.rng.randint(*self.ack_delay)
                self.acks.append((self.cycle + delay, int(dut.m_inval_line.value), int(dut.m_inval_size.value)))
