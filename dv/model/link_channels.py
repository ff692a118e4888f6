"""Drivers of a link port's packet channels, for testbenches that stand in for a peer agent."""

from collections import deque
from dataclasses import dataclass, field

SLOT_MASK = (1 << 128) - 1
DATA_CHANNELS = ("wrt", "dat")


@dataclass
class Packet:
    header: int
    slots: list = field(default_factory=list)
    record: object = None

    def beats(self):
        if not self.slots:
            return [(0, 0, True)]
        beats = []
        for start in range(0, len(self.slots), 4):
            chunk = self.slots[start:start + 4]
            data = 0
            for index, slot in enumerate(chunk):
                data |= slot << (128 * index)
            beats.append((data, len(chunk), start + 4 >= len(self.slots)))
        return beats


def _channel_signals(channel, dut, prefix, name):
    channel.valid = getattr(dut, f"{prefix}_{name}_valid")
    channel.ready = getattr(dut, f"{prefix}_{name}_ready")
    channel.header = getattr(dut, f"{prefix}_{name}_header")
    data = name in DATA_CHANNELS
    channel.data = getattr(dut, f"{prefix}_{name}_data") if data else None
    channel.count = getattr(dut, f"{prefix}_{name}_count") if data else None
    channel.last = getattr(dut, f"{prefix}_{name}_last") if data else None


class Source:
    """One transmit channel of the port (``<prefix>_s_<name>_*``)."""

    def __init__(self, dut, prefix, name):
        self.name = name
        _channel_signals(self, dut, f"{prefix}_s", name)
        self.queue = deque()
        self.beat = 0
        self.valid.value = 0

    def clear(self):
        self.queue.clear()
        self.beat = 0

    def drive(self):
        if not self.queue:
            self.valid.value = 0
            return
        packet = self.queue[0]
        self.valid.value = 1
        self.header.value = packet.header
        if self.data is not None:
            data, count, last = packet.beats()[self.beat]
            self.data.value = data
            self.count.value = count
            self.last.value = int(last)

    def sample(self):
        """Returns the packet whose first beat was taken this cycle, or None."""
        if not self.queue or not (int(self.valid.value) and int(self.ready.value)):
            return None
        packet = self.queue[0]
        first = self.beat == 0
        self.beat += 1
        if self.data is None or self.beat == len(packet.beats()):
            self.queue.popleft()
            self.beat = 0
        return packet if first else None


class Sink:
    """One receive channel of the port (``<prefix>_m_<name>_*``), ready at random or held."""

    def __init__(self, dut, prefix, name, rng, ready_rate):
        self.name = name
        self.rng = rng
        _channel_signals(self, dut, f"{prefix}_m", name)
        self.ready_rate = ready_rate
        self.held = False
        self.slots = []
        self.ready_now = 0

    def drive(self):
        self.ready_now = int(not self.held and self.rng.random() < self.ready_rate)
        self.ready.value = self.ready_now

    def sample(self):
        if not (self.ready_now and int(self.valid.value)):
            return None
        header = int(self.header.value)
        if self.data is None:
            return Packet(header)
        data = int(self.data.value)
        self.slots.extend((data >> (128 * index)) & SLOT_MASK for index in range(int(self.count.value)))
        if not int(self.last.value):
            return None
        packet = Packet(header, self.slots)
        self.slots = []
        return packet

    def cut(self):
        self.slots = []
