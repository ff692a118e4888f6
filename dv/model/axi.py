"""AXI4 burst arithmetic of the GPU slave: acceptance, beat addresses, lanes and sectors."""

from dataclasses import dataclass

from . import defs


@dataclass(frozen=True)
class Burst:
    addr: int
    len: int
    size: int
    burst: int

    @property
    def beats(self):
        return self.len + 1

    @property
    def beat_bytes(self):
        return 1 << self.size

    @property
    def total_bytes(self):
        return self.beats * self.beat_bytes

    def wrap_bounds(self):
        total = self.total_bytes
        low = (self.addr // total) * total
        return low, low + total

    def accepted(self):
        """True when the slave must take the burst to the link rather than answer SLVERR."""
        if self.burst not in (defs.BURST_INCR, defs.BURST_WRAP):
            return False
        if self.size > 6:
            return False
        line = self.addr >> defs.LINE_SHIFT
        if self.burst == defs.BURST_WRAP:
            if self.beats not in (2, 4, 8, 16):
                return False
            if self.addr % self.beat_bytes:
                return False
            low, high = self.wrap_bounds()
            return (low >> defs.LINE_SHIFT) == line and ((high - 1) >> defs.LINE_SHIFT) == line
        last = self.beat_addresses()[-1]
        end = (last // self.beat_bytes) * self.beat_bytes + self.beat_bytes - 1
        return (end >> defs.LINE_SHIFT) == line

    def beat_addresses(self):
        """Address of each beat; the first may be unaligned."""
        size = self.beat_bytes
        addresses = [self.addr]
        aligned = (self.addr // size) * size
        if self.burst == defs.BURST_FIXED:
            return [self.addr] * self.beats
        if self.burst == defs.BURST_WRAP:
            low, high = self.wrap_bounds()
            current = aligned
            for _ in range(1, self.beats):
                current += size
                if current >= high:
                    current = low
                addresses.append(current)
            return addresses
        current = aligned
        for _ in range(1, self.beats):
            current += size
            addresses.append(current)
        return addresses

    def beat_lanes(self):
        """For each beat, the list of (byte address, lane) it carries."""
        size = self.beat_bytes
        result = []
        for address in self.beat_addresses():
            aligned = (address // size) * size
            lanes = []
            for byte in range(address, aligned + size):
                lanes.append((byte, byte % defs.AXI_DATA_BYTES))
            result.append(lanes)
        return result

    def bytes_touched(self):
        touched = set()
        for lanes in self.beat_lanes():
            for byte, _ in lanes:
                touched.add(byte)
        return touched

    @property
    def line(self):
        return self.addr >> defs.LINE_SHIFT

    def sector_mask(self):
        mask = 0
        for byte in self.bytes_touched():
            mask |= 1 << ((byte % defs.LINE_BYTES) // defs.SECTOR_BYTES)
        return mask


def granule_mask(mask, granule_code):
    """Round a sector mask out to whole granules of the line."""
    per = defs.GRANULE_BYTES[granule_code] // defs.SECTOR_BYTES
    result = 0
    for start in range(0, defs.SECTORS, per):
        group = ((1 << per) - 1) << start
        if mask & group:
            result |= group
    return result


def read_beat_data(burst, image):
    """Expected rdata of each beat for a line image: bytes in their lanes, other lanes zero."""
    base = burst.line << defs.LINE_SHIFT
    beats = []
    for lanes in burst.beat_lanes():
        word = 0
        for byte, lane in lanes:
            word |= image[byte - base] << (8 * lane)
        beats.append(word)
    return beats


def beat_lane_mask(lanes):
    mask = 0
    for _, lane in lanes:
        mask |= 0xFF << (8 * lane)
    return mask


def write_bytes(burst, beats):
    """Bytes written by a burst given its (wdata, wstrb) beats: {line offset: value}."""
    written = {}
    base = burst.line << defs.LINE_SHIFT
    for lanes, (data, strobe) in zip(burst.beat_lanes(), beats):
        for byte, lane in lanes:
            if (strobe >> lane) & 1:
                written[byte - base] = (data >> (8 * lane)) & 0xFF
    return written
