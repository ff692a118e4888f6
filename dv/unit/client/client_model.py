"""Link-side packets of the client and the scoreboard that pairs them with the memory model."""

from dataclasses import dataclass, field

from dv.model import defs

SLOT_BITS = 128
SLOT_MASK = (1 << SLOT_BITS) - 1
BEAT_SLOTS = 4
TAGS = 256


class ScoreboardError(AssertionError):
    pass


def make_header(opcode, tag=0, line=0, mask=0, partial=0, err=0):
    return (opcode & 0x1F) | (err & 0x7) << 5 | (mask & 0xFF) << 8 | (tag & 0xFFF) << 16 \
        | (line & ((1 << 45) - 1)) << 32 | (partial & 1) << 77


@dataclass
class Header:
    opcode: int
    err: int
    mask: int
    tag: int
    line: int
    partial: int
    rest: int

    @classmethod
    def decode(cls, value):
        return cls(opcode=value & 0x1F, err=(value >> 5) & 0x7, mask=(value >> 8) & 0xFF,
                   tag=(value >> 16) & 0xFFF, line=(value >> 32) & ((1 << 45) - 1),
                   partial=(value >> 77) & 1, rest=value >> 78)


def sector_value(image, sector):
    return int.from_bytes(bytes(image[16 * sector:16 * sector + 16]), "little")


@dataclass
class WritePacket:
    """One WriteSectors: `written` maps line offsets to byte values."""
    tag: int
    line: int
    written: dict

    @property
    def mask(self):
        mask = 0
        for offset in self.written:
            mask |= 1 << (offset // defs.SECTOR_BYTES)
        return mask

    @property
    def partial(self):
        if not self.written:
            # a write with no strobe bit carries only an empty byte-enable slot
            return 1
        for sector in defs.mask_sectors(self.mask):
            if any(16 * sector + index not in self.written for index in range(16)):
                return 1
        return 0

    def header(self):
        return make_header(defs.OP_WRITE_SECTORS, self.tag, self.line, self.mask, self.partial)

    def slots(self):
        slots = []
        if self.partial:
            enables = 0
            for offset in self.written:
                enables |= 1 << offset
            slots.append(enables)
        for sector in defs.mask_sectors(self.mask):
            value = 0
            for index in range(16):
                value |= self.written.get(16 * sector + index, 0) << (8 * index)
            slots.append(value)
        return slots

    def beats(self):
        """(count, data, last) per beat."""
        slots = self.slots()
        beats = []
        for start in range(0, len(slots), BEAT_SLOTS):
            chunk = slots[start:start + BEAT_SLOTS]
            data = 0
            for index, slot in enumerate(chunk):
                data |= slot << (SLOT_BITS * index)
            beats.append((len(chunk), data, start + BEAT_SLOTS >= len(slots)))
        return beats


@dataclass
class ReadRecord:
    tag: int
    line: int
    mask: int
    bound: object
    accepted: int
    hit_candidate: bool = False


@dataclass
class WriteRecord:
    packet: WritePacket
    pending: object
    accepted: int = None


@dataclass
class LinkBoard:
    """Pairs every ReadSectors and WriteSectors with its one answer and checks the data."""
    memory: object
    reads: dict = field(default_factory=dict)
    writes: dict = field(default_factory=dict)
    answered_reads: int = 0
    answered_writes: int = 0
    read_errors: int = 0
    latencies: list = field(default_factory=list)
    orphan_reads: set = field(default_factory=set)
    orphan_writes: set = field(default_factory=set)
    error_lines: dict = field(default_factory=dict)
    errors: list = field(default_factory=list)

    def outstanding(self):
        return sum(len(records) for records in self.reads.values()) + len(self.writes)

    def tag_busy(self, tag):
        return bool(self.reads.get(tag)) or tag in self.writes or tag in self.orphan_writes or any(
            orphan[0] == tag for orphan in self.orphan_reads)

    def orphan_all(self):
        """Link down: requests taken before it are finished locally and never answered."""
        for tag, records in self.reads.items():
            for record in records:
                self.orphan_reads.add((tag, record.mask))
        for tag, record in self.writes.items():
            self.orphan_writes.add(tag)
            self.memory.fail_write(record.pending)
        self.reads.clear()
        self.writes.clear()

    def write_cut(self, tag):
        """A WriteSectors cut by a link down after its first beat is never performed and never answered."""
        record = self.writes.pop(tag)
        self.memory.drop_write(record.pending)
        self.orphan_writes.add(tag)

    def _check_orphan(self, header, what):
        if (header.tag, header.mask) in self.orphan_reads or (
                header.opcode == defs.OP_WRITE_DONE and header.tag in self.orphan_writes):
            raise ScoreboardError(f"{what} tag {header.tag} mask {header.mask:#04x} answers a request "
                                  f"taken before the link went down")

    def read_sent(self, cycle, tag, line, mask, hit_candidate=False):
        records = self.reads.setdefault(tag, [])
        for record in records:
            if record.line != line:
                raise ScoreboardError(f"testbench: tag {tag} reused for line {line:#x} while busy")
            if record.mask & mask:
                raise ScoreboardError(f"testbench: follow-up of tag {tag} overlaps mask {record.mask:#04x}")
        if tag in self.writes:
            raise ScoreboardError(f"testbench: tag {tag} is a pending write")
        bound = self.memory.bound_now(line, include_pending=False)
        records.append(ReadRecord(tag, line, mask, bound, cycle, hit_candidate))

    def write_sent(self, cycle, packet):
        if self.tag_busy(packet.tag):
            raise ScoreboardError(f"testbench: write tag {packet.tag} is busy")
        pending = self.memory.open_write(("gpu", packet.tag, cycle), packet.line, cycle)
        self.memory.write_data(pending, packet.written)
        self.writes[packet.tag] = WriteRecord(packet, pending, cycle)

    def _take_read(self, header, what):
        records = self.reads.get(header.tag, [])
        for index, record in enumerate(records):
            if record.mask == header.mask:
                records.pop(index)
                if not records:
                    self.reads.pop(header.tag)
                return record
        outstanding = [f"{r.mask:#04x}" for r in records]
        raise ScoreboardError(f"{what} tag {header.tag} mask {header.mask:#04x} matches no ReadSectors "
                              f"(masks outstanding on the tag: {outstanding})")

    def read_data(self, cycle, header_value, slots, first_valid):
        header = Header.decode(header_value)
        if header.opcode != defs.OP_READ_DATA:
            raise ScoreboardError(f"m_dat carries opcode {header.opcode:#x}, expected ReadData")
        if header.rest or header.partial:
            raise ScoreboardError(f"ReadData tag {header.tag}: PARTIAL or reserved header bits set")
        self._check_orphan(header, "ReadData")
        record = self._take_read(header, "ReadData")
        if header.err != defs.ERR_OK:
            raise ScoreboardError(f"ReadData tag {header.tag} with ERR {header.err}")
        sectors = defs.mask_sectors(header.mask)
        if len(slots) != len(sectors):
            raise ScoreboardError(f"ReadData tag {header.tag}: {len(slots)} slots for mask {header.mask:#04x}")
        observed = {}
        for sector, slot in zip(sectors, slots):
            for index, value in enumerate(slot.to_bytes(16, "little")):
                observed[16 * sector + index] = value
        self.memory.check(record.bound, observed, f"ReadData tag {header.tag} mask {header.mask:#04x}")
        self.answered_reads += 1
        self.latencies.append((record, first_valid - record.accepted))
        return record

    def response(self, cycle, header_value):
        header = Header.decode(header_value)
        if header.rest or header.partial:
            raise ScoreboardError(f"m_rsp opcode {header.opcode:#x} tag {header.tag}: reserved header bits set")
        self._check_orphan(header, "ReadError" if header.opcode == defs.OP_READ_ERROR else "WriteDone")
        if header.opcode == defs.OP_READ_ERROR:
            record = self._take_read(header, "ReadError")
            entry = self.memory.order(record.line)
            if not entry.poisoned and record.line not in self.error_lines:
                raise ScoreboardError(f"ReadError ERR {header.err} for tag {header.tag} line {record.line:#x}, "
                                      f"which the home never failed")
            if header.err == defs.ERR_OK:
                raise ScoreboardError(f"ReadError tag {header.tag} with ERR OK")
            self.read_errors += 1
            self.errors.append(("read", header.tag, header.mask, record.line, header.err))
            return "read_error"
        if header.opcode == defs.OP_WRITE_DONE:
            record = self.writes.pop(header.tag, None)
            if record is None:
                raise ScoreboardError(f"WriteDone tag {header.tag} with no WriteSectors outstanding")
            line = record.packet.line
            if header.err == defs.ERR_OK:
                self.memory.commit_write(record.pending)
            elif self.memory.order(line).poisoned:
                self.memory.fail_write(record.pending)
            elif line in self.error_lines:
                # an error Comp leaves the line as it was, so the write is not performed
                self.memory.drop_write(record.pending)
            else:
                raise ScoreboardError(f"WriteDone tag {header.tag} line {line:#x} with ERR {header.err}")
            if header.err != defs.ERR_OK:
                self.errors.append(("write", header.tag, record.packet.mask, line, header.err))
            self.answered_writes += 1
            return "write_done"
        raise ScoreboardError(f"m_rsp carries opcode {header.opcode:#x}")

    def forget_all(self):
        """A client reset: answers of requests taken before it never come."""
        for records in self.reads.values():
            for record in records:
                self.memory.order(record.line)
        for record in self.writes.values():
            self.memory.fail_write(record.pending)
        self.reads.clear()
        self.writes.clear()
