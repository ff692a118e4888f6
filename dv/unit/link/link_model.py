"""Reference model of the link port: packets, flits, CRC and per-channel delivery."""

from collections import deque
from dataclasses import dataclass, field

# Channels in credit order
REQ, WRT, SNP, RSP, DAT = range(5)
CHANNELS = ("req", "wrt", "snp", "rsp", "dat")
DATA_CHANNELS = (WRT, DAT)
HEADER_CHANNELS = (REQ, SNP, RSP)
BUFFER_ENTRIES = (256, 256, 64, 256, 512)

# An RSP header arrives with OPCODE, ERR, MASK and TAG only, the rest zero
RSP_FIELD_BITS = 28

# Slot kinds
KIND_EMPTY = 0
KIND_DATA = 6
KIND_OF_CHANNEL = (1, 2, 3, 4, 5)
CHANNEL_OF_KIND = {kind: channel for channel, kind in enumerate(KIND_OF_CHANNEL)}

# Opcodes of each channel, both directions
OPCODES = (
    (0x01, 0x15, 0x16),
    (0x02, 0x17),
    (0x03,),
    (0x05, 0x06, 0x07, 0x11, 0x12, 0x13, 0x14),
    (0x04, 0x10),
)

SLOTS = 4
SLOT_BITS = 128
SLOT_MASK = (1 << SLOT_BITS) - 1
SEQ_MODULO = 256
REPLAY_DEPTH = 192
REPLAY_TIMEOUT = 256
# cycles after reset in which a port ignores every flit it receives
QUIET = 64
# flits of a running replay still sent after a second request arrives
RESTART_RESENDS = 4
CRC_POLY = 0x04C11DB7
CRC_BITS = 576


def _make_crc_table():
    table = []
    for byte in range(256):
        crc = byte << 24
        for _ in range(8):
            crc = (crc << 1) ^ CRC_POLY if crc & 0x80000000 else crc << 1
        table.append(crc & 0xFFFFFFFF)
    return table


CRC_TABLE = _make_crc_table()


def crc32(body):
    """CRC over flit bits [575:0], most significant byte first, no reflection or inversion."""
    crc = 0xFFFFFFFF
    for shift in range(CRC_BITS - 8, -8, -8):
        crc = ((crc << 8) & 0xFFFFFFFF) ^ CRC_TABLE[((crc >> 24) ^ (body >> shift)) & 0xFF]
    return crc


def crc32_serial(body):
    crc = 0xFFFFFFFF
    for bit in range(CRC_BITS - 1, -1, -1):
        top = ((crc >> 31) ^ (body >> bit)) & 1
        crc = ((crc << 1) & 0xFFFFFFFF) ^ (CRC_POLY if top else 0)
    return crc


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


@dataclass
class Flit:
    payload: int
    word: int
    crc: int

    @classmethod
    def decode(cls, raw):
        return cls(payload=raw & ((1 << 512) - 1), word=bits(raw, 575, 512), crc=raw >> 576)

    @property
    def crc_good(self):
        return crc32(self.payload | (self.word << 512)) == self.crc

    def slot(self, index):
        return (self.payload >> (SLOT_BITS * index)) & SLOT_MASK

    @property
    def seq(self):
        return bits(self.word, 7, 0)

    def kind(self, index):
        return bits(self.word, 10 + 3 * index, 8 + 3 * index)

    def credit(self, channel):
        return bits(self.word, 23 + 4 * channel, 20 + 4 * channel)

    @property
    def init(self):
        return bool(bits(self.word, 40, 40))

    @property
    def just_reset(self):
        return bool(bits(self.word, 41, 41))

    @property
    def sequenced(self):
        return bool(bits(self.word, 42, 42))

    @property
    def ack_valid(self):
        return bool(bits(self.word, 43, 43))

    @property
    def ack_seq(self):
        return bits(self.word, 51, 44)

    @property
    def replay_req(self):
        return bool(bits(self.word, 52, 52))

    @property
    def replay_seq(self):
        return bits(self.word, 60, 53)

    @property
    def sequenced_part(self):
        return self.word & ((1 << 42) - 1)


def make_header(opcode, mask=0, tag=0, line=0, err=0, partial=False):
    return ((opcode & 0x1F) | ((err & 7) << 5) | ((mask & 0xFF) << 8) | ((tag & 0xFFF) << 16)
            | ((line & ((1 << 45) - 1)) << 32) | (int(partial) << 77))


def delivered_header(channel, header):
    if channel == RSP:
        return header & ((1 << RSP_FIELD_BITS) - 1)
    return header


def header_data_slots(header):
    return bin(bits(header, 15, 8)).count("1") + bits(header, 77, 77)


@dataclass
class Packet:
    channel: int
    header: int
    slots: list = field(default_factory=list)
    paused: bool = field(default=False, compare=False)

    @property
    def link_slots(self):
        """Slots the packet takes on the link and in the receive buffer, header included."""
        return 1 + len(self.slots)

    def beats(self):
        """(count, data, last) of each beat on a data channel."""
        result = []
        for start in range(0, len(self.slots), SLOTS):
            chunk = self.slots[start:start + SLOTS]
            data = 0
            for index, slot in enumerate(chunk):
                data |= slot << (SLOT_BITS * index)
            result.append((len(chunk), data, start + SLOTS >= len(self.slots)))
        return result

    def describe(self):
        return (f"{CHANNELS[self.channel]} op {self.header & 0x1F:#x} line {bits(self.header, 76, 32):#x} "
                f"mask {bits(self.header, 15, 8):#04x} partial {bits(self.header, 77, 77)} slots {len(self.slots)}")


class PacketFactory:
    """Random legal packets; LINE carries a serial number, so every packet is unique."""

    def __init__(self, rng, name):
        self.rng = rng
        self.serial = 0
        self.base = rng.getrandbits(20) << 24
        self.name = name

    def make(self, channel, sectors=None, partial=None):
        rng = self.rng
        self.serial += 1
        line = self.base | self.serial
        opcode = rng.choice(OPCODES[channel])
        tag = rng.getrandbits(12)
        if channel == RSP:
            # RSP keeps no LINE, so its TAG carries the serial number instead
            tag = self.serial & 0xFFF
        err = rng.choice((0, 0, 0, rng.randrange(1, 6)))
        if channel in HEADER_CHANNELS:
            return Packet(channel, make_header(opcode, rng.getrandbits(8), tag, line, err))
        if sectors is None:
            sectors = rng.randint(1, 8)
        mask = 0
        while bin(mask).count("1") < sectors:
            mask |= 1 << rng.randrange(8)
        if partial is None:
            partial = channel == WRT and rng.random() < 0.4
        slots = [rng.getrandbits(SLOT_BITS) for _ in range(sectors + int(partial))]
        return Packet(channel, make_header(opcode, mask, tag, line, err if channel == WRT else 0, partial), slots)


class DeliveryError(AssertionError):
    pass


class ChannelScoreboard:
    """Expected packets of one channel in one direction.

    Every packet taken by the transmitter while the link is up arrives exactly
    once, unchanged, in order. A packet caught by a reset may be lost, but only
    as a whole and never out of order. A packet taken before a reset of the
    receiver is stale and must never arrive after it.
    """

    def __init__(self, name):
        self.name = name
        self.expected = deque()
        self.stale = set()
        self.delivered = 0
        self.lost = 0

    def sent(self, packet, stale=False):
        self.expected.append([packet, not stale])
        if stale:
            self.stale.add(id(packet))

    def mark_lossy(self):
        for entry in self.expected:
            entry[1] = False

    def mark_stale(self):
        for entry in self.expected:
            entry[1] = False
            self.stale.add(id(entry[0]))

    def drop_lossy(self):
        """At the end of a reset window: whatever is still expected from before can no longer come."""
        while self.expected and not self.expected[0][1]:
            want, _ = self.expected.popleft()
            self.stale.discard(id(want))
            self.lost += 1

    def outstanding(self):
        return sum(1 for _, must in self.expected if must)

    def received(self, packet):
        while self.expected:
            want, must = self.expected[0]
            if delivered_header(want.channel, want.header) == packet.header and want.slots == packet.slots:
                if id(want) in self.stale:
                    raise DeliveryError(f"{self.name}: received {packet.describe()}, taken before the receiver's "
                                        f"last reset")
                self.expected.popleft()
                self.delivered += 1
                return
            if must:
                raise DeliveryError(f"{self.name}: received {packet.describe()}, expected {want.describe()}")
            self.expected.popleft()
            self.stale.discard(id(want))
            self.lost += 1
        raise DeliveryError(f"{self.name}: received {packet.describe()} with nothing expected")


def three_responses(contents):
    """A flit's packets are DAT answers: the tail of one, a whole one and the head of a third."""
    return (len(contents) == 3 and all(channel == DAT for channel, _, _ in contents)
            and contents[1][2] == 1 + header_data_slots(contents[1][1]))


def describe_flit(flit):
    names = {0: "-", 1: "REQ", 2: "WRT", 3: "SNP", 4: "RSP", 5: "DAT", 6: "d", 7: "?"}
    slots = []
    for index in range(SLOTS):
        kind = flit.kind(index)
        text = names[kind]
        if kind in (2, 5):
            text += f"+{header_data_slots(flit.slot(index))}"
        slots.append(text)
    return f"{flit.seq}:" + ",".join(slots)


class LaneMonitor:
    """Watches one direction of the PHY: the sender's flits and the acknowledgements coming back.

    It checks the CRC and the link word of every flit sent, that a resent flit
    repeats its first transmission and that the replay buffer never holds more
    than its depth, and counts first transmissions per channel and the credit
    returns carried.
    """

    def __init__(self, name):
        self.name = name
        self.errors = []
        self.flits_sent = 0
        self.max_outstanding = 0
        self.source_of = None
        self.gaps_after_pause = 0
        self.reset()

    def reset(self):
        self.next_new = 0
        self.oldest = 0
        self.sent = {}
        self.first_flits = 0
        self.resends = 0
        self.idle_flits = 0
        self.consumed = [0] * 5
        self.returned = [0] * 5
        self.data_channel = None
        self.data_header = None
        self.data_remaining = 0
        self.data_source = None
        self.data_index = 0
        self.contents = {}
        self.contents_log = []
        self.init_sizes = None
        self.first_log = []
        self.resend_cycles = set()
        self.replay_requests = []
        self.replaying = None
        self.resends_acknowledged = 0
        self.rx_expected = 0
        self.rx_waiting = False
        self.requests_in_dropped = 0

    def error(self, text):
        recent = " | ".join(describe_flit(flit) for _, flit in self.first_log[-3:])
        self.errors.append(f"{self.name}: {text} (last flits {recent})")

    @property
    def outstanding(self):
        return (self.next_new - self.oldest) % SEQ_MODULO

    def transmit(self, cycle, raw):
        """A flit at the sender's PHY output."""
        flit = Flit.decode(raw)
        self.flits_sent += 1
        if not flit.crc_good:
            self.error(f"cycle {cycle}: flit sent with a bad CRC")
            return None
        if flit.replay_req and not flit.init:
            self.replay_requests.append((cycle, flit.replay_seq))
        if flit.init:
            if flit.sequenced:
                self.error(f"cycle {cycle}: INIT flit marked sequenced")
            sizes = tuple(bits(flit.slot(0), 16 * c + 15, 16 * c) for c in range(5))
            if sizes != BUFFER_ENTRIES:
                self.error(f"cycle {cycle}: INIT carries buffer sizes {sizes}, expected {BUFFER_ENTRIES}")
            if self.first_flits or self.init_sizes is None:
                self.reset()
            self.init_sizes = sizes
            return None
        if not flit.sequenced:
            self.idle_flits += 1
            if flit.seq != self.next_new:
                self.error(f"cycle {cycle}: idle flit SEQ {flit.seq}, next number is {self.next_new}")
            return None
        if all(flit.kind(i) == KIND_EMPTY for i in range(SLOTS)) and not any(flit.credit(c) for c in range(5)):
            self.error(f"cycle {cycle}: sequenced flit {flit.seq} with no slot and no credit")
        key = (flit.sequenced_part, flit.payload)
        if flit.seq != self.next_new:
            original = self.sent.get(flit.seq)
            if original is None:
                self.error(f"cycle {cycle}: flit {flit.seq} is neither new ({self.next_new}) nor sent before")
            elif original != key:
                self.error(f"cycle {cycle}: resent flit {flit.seq} differs from its first transmission")
            if (flit.seq - self.oldest) % SEQ_MODULO >= self.outstanding:
                self.resends_acknowledged += 1
            self.resends += 1
            self.resend_cycles.add(cycle)
            self.replaying = (flit.seq + 1) % SEQ_MODULO
            if self.replaying == self.next_new:
                self.replaying = None
            return None
        # a replay resends in order up to the newest flit before any new one
        if self.replaying is not None:
            self.error(f"cycle {cycle}: new flit {flit.seq} during a replay that has not resent {self.replaying}")
            self.replaying = None
        if self.outstanding >= REPLAY_DEPTH:
            self.error(f"cycle {cycle}: new flit {flit.seq} with {self.outstanding} unacknowledged")
        self.sent[flit.seq] = key
        self.next_new = (self.next_new + 1) % SEQ_MODULO
        self.max_outstanding = max(self.max_outstanding, self.outstanding)
        self.first_flits += 1
        contents = self._count_slots(cycle, flit)
        self.contents[flit.seq] = contents
        self.contents_log.append(contents)
        self.first_log.append((cycle, flit))
        return flit

    def _count_slots(self, cycle, flit):
        """Counts the slots per channel and checks data slots against their source packet.

        Returns the packets with a slot in the flit, in slot order, as
        [channel, header, slots in this flit].
        """
        contents = []
        for channel in range(5):
            self.returned[channel] += flit.credit(channel)
        gap = False
        for index in range(SLOTS):
            kind = flit.kind(index)
            if kind == KIND_DATA:
                if not self.data_remaining:
                    self.error(f"cycle {cycle}: data slot outside a data packet in flit {flit.seq}")
                    continue
                if gap:
                    self.error(f"cycle {cycle}: data slot after an empty slot of its packet in flit {flit.seq}")
                self._check_data_slot(cycle, flit, index)
                if not contents or contents[-1][1] != self.data_header:
                    contents.append([self.data_channel, self.data_header, 0])
                contents[-1][2] += 1
                self.consumed[self.data_channel] += 1
                self.data_remaining -= 1
                continue
            if kind == KIND_EMPTY:
                if self.data_remaining and not gap:
                    gap = True
                    self._check_gap(cycle, flit)
                continue
            if self.data_remaining:
                self.error(f"cycle {cycle}: slot kind {kind} inside a data packet in flit {flit.seq}")
                self.data_remaining = 0
            if kind not in CHANNEL_OF_KIND:
                self.error(f"cycle {cycle}: undefined slot kind {kind}")
                continue
            channel = CHANNEL_OF_KIND[kind]
            self.consumed[channel] += 1
            contents.append([channel, flit.slot(index), 1])
            if channel in DATA_CHANNELS:
                self.data_channel = channel
                self.data_header = flit.slot(index)
                self.data_remaining = header_data_slots(self.data_header)
                self.data_source = self.source_of(self.data_header) if self.source_of else None
                self.data_index = 0
        return contents

    def _check_data_slot(self, cycle, flit, index):
        """The byte-enable slot, then the sectors in ascending order, exactly as the source gave them."""
        packet = self.data_source
        position = self.data_index
        self.data_index += 1
        if packet is None:
            return
        if position >= len(packet.slots) or flit.slot(index) != packet.slots[position]:
            self.error(f"cycle {cycle}: slot {index} of flit {flit.seq} is not data slot {position} of "
                       f"{packet.describe()}")

    def _check_gap(self, cycle, flit):
        """Empty slots inside a packet are allowed only after its source paused between beats."""
        packet = self.source_of(self.data_header) if self.source_of else None
        if packet is None:
            self.error(f"cycle {cycle}: empty slot inside a packet of unknown source in flit {flit.seq}")
        elif not packet.paused:
            self.error(f"cycle {cycle}: empty slot inside {packet.describe()}, whose source did not pause, "
                       f"in flit {flit.seq}")
        else:
            self.gaps_after_pause += 1

    def arrive(self, raw, corrupted):
        """A flit at the receiving port: tracks its expected number and error wait as the specification gives them."""
        if corrupted:
            self.rx_waiting = True
            return "corrupted"
        flit = Flit.decode(raw)
        if flit.init:
            self.rx_expected = 0
            self.rx_waiting = False
            return "init"
        if flit.sequenced and flit.seq == self.rx_expected:
            self.rx_expected = (self.rx_expected + 1) % SEQ_MODULO
            self.rx_waiting = False
            return "accepted"
        if not flit.sequenced:
            if flit.seq == self.rx_expected:
                self.rx_waiting = False
            return "idle"
        if flit.replay_req and self.rx_waiting:
            self.requests_in_dropped += 1
        return "dropped"

    def acknowledge(self, raw):
        """A flit arriving at the sender from its peer, uncorrupted; returns the replay entries it frees."""
        flit = Flit.decode(raw)
        if flit.init:
            return 0
        before = self.outstanding
        if flit.ack_valid:
            distance = (flit.ack_seq - self.oldest) % SEQ_MODULO
            if distance < self.outstanding:
                self.oldest = (flit.ack_seq + 1) % SEQ_MODULO
        if flit.replay_req:
            distance = (flit.replay_seq - self.oldest) % SEQ_MODULO
            if distance <= self.outstanding:
                self.oldest = flit.replay_seq
        return before - self.outstanding


def efficiency_target(requested_bytes):
    return requested_bytes / (requested_bytes + 16)
