"""Flits, link words, packet headers and the link receiver's acceptance rule."""

from dataclasses import dataclass, field

from . import defs

CRC_POLY = 0x04C11DB7
CRC_INIT = 0xFFFFFFFF
CRC_BITS = 576
LINK_WORD_LSB = 512
CRC_LSB = 576


def _crc_table():
    table = []
    for byte in range(256):
        crc = byte << 24
        for _ in range(8):
            crc = ((crc << 1) ^ CRC_POLY) if crc & 0x80000000 else (crc << 1)
        table.append(crc & 0xFFFFFFFF)
    return table


_TABLE = _crc_table()


def crc32_bits(value, bits=CRC_BITS, init=CRC_INIT):
    """CRC-32 of `bits` bits of `value`, shifted in from the top bit, no reflection or final inversion."""
    crc = init
    whole = bits - bits % 8
    for shift in range(bits - 8, bits - whole - 8, -8):
        crc = ((crc << 8) & 0xFFFFFFFF) ^ _TABLE[((crc >> 24) ^ (value >> shift)) & 0xFF]
    for bit in range(bits % 8 - 1, -1, -1):
        top = ((crc >> 31) ^ (value >> bit)) & 1
        crc = ((crc << 1) & 0xFFFFFFFF) ^ (CRC_POLY if top else 0)
    return crc


def crc32_bitwise(value, bits=CRC_BITS, init=CRC_INIT):
    """Bit-serial form of the same CRC, kept as an independent check of the table form."""
    crc = init
    for bit in range(bits - 1, -1, -1):
        top = ((crc >> 31) ^ (value >> bit)) & 1
        crc = ((crc << 1) & 0xFFFFFFFF) ^ (CRC_POLY if top else 0)
    return crc


def flit_crc(flit):
    return crc32_bits(flit & ((1 << CRC_BITS) - 1))


def crc_good(flit):
    return (flit >> CRC_LSB) == flit_crc(flit)


def seal(flit):
    """Write the CRC into bits [607:576]."""
    body = flit & ((1 << CRC_BITS) - 1)
    return body | (crc32_bits(body) << CRC_LSB)


def _field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


@dataclass
class LinkWord:
    seq: int = 0
    kinds: tuple = (0, 0, 0, 0)
    credits: tuple = (0, 0, 0, 0, 0)
    init: bool = False
    just_reset: bool = False
    sequenced: bool = False
    ack_valid: bool = False
    ack_seq: int = 0
    replay_req: bool = False
    replay_seq: int = 0

    @classmethod
    def decode(cls, word):
        return cls(
            seq=_field(word, 7, 0),
            kinds=tuple(_field(word, 10 + 3 * i, 8 + 3 * i) for i in range(defs.SLOTS)),
            credits=tuple(_field(word, 23 + 4 * c, 20 + 4 * c) for c in range(defs.CH_DAT + 1)),
            init=bool(_field(word, 40, 40)),
            just_reset=bool(_field(word, 41, 41)),
            sequenced=bool(_field(word, 42, 42)),
            ack_valid=bool(_field(word, 43, 43)),
            ack_seq=_field(word, 51, 44),
            replay_req=bool(_field(word, 52, 52)),
            replay_seq=_field(word, 60, 53),
        )

    def encode(self):
        word = self.seq & 0xFF
        for i, kind in enumerate(self.kinds):
            word |= (kind & 7) << (8 + 3 * i)
        for channel, credit in enumerate(self.credits):
            word |= (credit & 0xF) << (20 + 4 * channel)
        word |= int(self.init) << 40
        word |= int(self.just_reset) << 41
        word |= int(self.sequenced) << 42
        word |= int(self.ack_valid) << 43
        word |= (self.ack_seq & 0xFF) << 44
        word |= int(self.replay_req) << 52
        word |= (self.replay_seq & 0xFF) << 53
        return word

    @property
    def sequenced_part(self):
        return self.encode() & ((1 << 42) - 1)


@dataclass
class Header:
    opcode: int
    err: int = 0
    mask: int = 0
    tag: int = 0
    line: int = 0
    partial: bool = False
    extra: int = 0

    @classmethod
    def decode(cls, slot):
        return cls(
            opcode=_field(slot, 4, 0),
            err=_field(slot, 7, 5),
            mask=_field(slot, 15, 8),
            tag=_field(slot, 27, 16),
            line=_field(slot, 76, 32),
            partial=bool(_field(slot, 77, 77)),
            extra=(slot >> 78) | (_field(slot, 31, 28) << 100),
        )

    def encode(self):
        return ((self.opcode & 0x1F) | ((self.err & 7) << 5) | ((self.mask & 0xFF) << 8)
                | ((self.tag & 0xFFF) << 16) | ((self.line & ((1 << 45) - 1)) << 32)
                | (int(self.partial) << 77))

    @property
    def data_slots(self):
        """Slots that follow the header in its packet."""
        if defs.OPCODE_CHANNEL.get(self.opcode) in (defs.CH_WRT, defs.CH_DAT):
            return defs.popcount(self.mask) + int(self.partial)
        return 0


@dataclass
class Flit:
    payload: int
    word: LinkWord
    crc: int

    @classmethod
    def decode(cls, flit):
        return cls(
            payload=flit & ((1 << 512) - 1),
            word=LinkWord.decode((flit >> LINK_WORD_LSB) & ((1 << 64) - 1)),
            crc=flit >> CRC_LSB,
        )

    def slot(self, index):
        return (self.payload >> (defs.SLOT_W * index)) & ((1 << defs.SLOT_W) - 1)

    @property
    def idle(self):
        return not self.word.sequenced and not self.word.init


def make_flit(payload, word):
    return seal(payload | (word.encode() << LINK_WORD_LSB))


@dataclass
class Packet:
    header: Header
    slots: list = field(default_factory=list)
    kind: int = 0

    @property
    def channel(self):
        return defs.CHANNEL_OF_KIND[self.kind]

    def byte_enables(self):
        return self.slots[0] if self.header.partial else None

    def sectors(self):
        """Map sector index to its 16 bytes."""
        data = self.slots[1:] if self.header.partial else self.slots
        return {s: data[i].to_bytes(16, "little") for i, s in enumerate(defs.mask_sectors(self.header.mask))}


class LinkError(AssertionError):
    pass


class PacketAssembler:
    """Cuts the slots of accepted flits into packets."""

    def __init__(self, name):
        self.name = name
        self.current = None
        self.remaining = 0

    def reset(self):
        self.current = None
        self.remaining = 0

    def take(self, flit):
        done = []
        paused = False
        for index, kind in enumerate(flit.word.kinds):
            slot = flit.slot(index)
            if kind == defs.KIND_EMPTY:
                # a source pause inside a packet leaves the rest of the flit empty
                paused = paused or bool(self.remaining)
                continue
            if kind == defs.KIND_DATA:
                if not self.remaining:
                    raise LinkError(f"{self.name}: data slot outside a data packet")
                if paused:
                    raise LinkError(f"{self.name}: data slot after an empty slot of its packet in the same flit")
                self.current.slots.append(slot)
                self.remaining -= 1
                if not self.remaining:
                    done.append(self.current)
                    self.current = None
                continue
            if kind not in defs.HEADER_KINDS:
                raise LinkError(f"{self.name}: undefined slot kind {kind}")
            if self.remaining:
                raise LinkError(f"{self.name}: header inside a data packet")
            header = Header.decode(slot)
            expected_channel = defs.OPCODE_CHANNEL.get(header.opcode)
            if expected_channel != defs.CHANNEL_OF_KIND[kind]:
                raise LinkError(f"{self.name}: opcode {header.opcode:#x} in a {defs.CHANNEL_NAMES[defs.CHANNEL_OF_KIND[kind]]} header")
            if header.extra:
                raise LinkError(f"{self.name}: reserved header bits set")
            packet = Packet(header=header, kind=kind)
            if kind in defs.DATA_PACKET_KINDS:
                if header.data_slots == 0:
                    raise LinkError(f"{self.name}: data packet with no slot")
                self.current = packet
                self.remaining = header.data_slots
            else:
                done.append(packet)
        return done


class LinkReceiver:
    """What a correct receiver accepts from the flits at its PHY input.

    `take` returns the accepted flit (or None) and keeps the replay state the
    specification gives: a bad flit starts a wait for the expected number, and
    a sequenced flit out of order is dropped.
    """

    def __init__(self, name):
        self.name = name
        self.reset()

    def reset(self):
        self.expected = 0
        self.error_pending = False
        self.got_init = False
        self.up = False
        self.peer_reset_seen = 0
        self.crc_errors = 0
        self.first_error_expected = None
        self.duplicates = 0
        self.accepted = 0
        self.accepted_keys = []

    def take(self, raw):
        if not crc_good(raw):
            self.crc_errors += 1
            if self.first_error_expected is None:
                self.first_error_expected = self.expected
            self.error_pending = True
            return None
        flit = Flit.decode(raw)
        word = flit.word
        if word.init:
            # every good INIT restarts the sequence; one that finds the link up ends it
            if self.up:
                self.peer_reset_seen += 1
            self.up = not word.just_reset
            self.got_init = True
            self.expected = 0
            self.accepted_keys = []
            self.error_pending = False
            return None
        if not self.got_init:
            return None
        self.up = True
        if not word.sequenced:
            if self.error_pending and word.seq == self.expected:
                self.error_pending = False
            return None
        if word.seq != self.expected:
            if not self.error_pending:
                self.duplicates += 1
            return None
        self.expected = (self.expected + 1) % defs.SEQ_MOD
        self.error_pending = False
        self.accepted += 1
        self.accepted_keys.append((word.sequenced_part, flit.payload))
        return flit


class LinkTransmitLog:
    """Checks a sender's flits: a resent flit repeats its original slots and credits."""

    def __init__(self, name):
        self.name = name
        self.reset()

    def reset(self):
        self.sent = {}
        self.first_order = []
        self.next_new = 0
        self.first_sends = 0
        self.resends = 0

    def take(self, raw):
        flit = Flit.decode(raw)
        word = flit.word
        if word.init:
            self.reset()
            return
        if not word.sequenced:
            return
        key = (word.sequenced_part, flit.payload)
        if word.seq == self.next_new:
            self.sent[word.seq] = key
            self.first_order.append(key)
            self.next_new = (self.next_new + 1) % defs.SEQ_MOD
            self.first_sends += 1
            return
        original = self.sent.get(word.seq)
        if original is None:
            raise LinkError(f"{self.name}: sequence {word.seq} sent out of order (next new {self.next_new})")
        if original != key:
            raise LinkError(f"{self.name}: resent flit {word.seq} differs from its first transmission")
        self.resends += 1


def pack_efficiency(sector_counts, header_slots=1):
    """Data efficiency of dense packing for packets of the given sector counts."""
    data = sum(sector_counts)
    return data / (data + header_slots * len(sector_counts))
