"""Host side of the link as the GPU port sees it: CPU memory, ReadSectors and WriteSectors answers."""

import heapq
from dataclasses import dataclass, field

from dv.model import defs
from dv.model.axi import granule_mask
from dv.model.flit import Header
from dv.model.memory import CheckError, initial_image

SLOT_MASK = (1 << defs.SLOT_W) - 1
MSHRS = 256


@dataclass
class Request:
    tag: int
    line: int
    mask: int
    cycle: int
    write: bool = False
    partial: bool = False
    slots: list = field(default_factory=list)
    err: int = 0
    # cycle the answer joined the DAT or RSP queue
    queued: int = None


@dataclass(order=True)
class Scheduled:
    due: int
    order: int
    request: Request = field(compare=False)


class LinkHost:
    """Memory image of CPU memory and the answers of the host agent.

    Writes are applied when their WriteSectors arrives, except those answered
    by an erroring WriteDone, which are not performed. Each ReadSectors gets
    exactly one answer after a random delay, in any order across requests,
    with the sectors asked for taken from the image when the answer is sent,
    or, with `answer_at_request`, when the request arrives.
    """

    def __init__(self, seed, rng):
        self.seed = seed
        self.rng = rng
        self.images = {}
        self.delay = (4, 60)
        self.error_rate = 0.0
        self.error_lines = set()
        self.random_error_lines = set()
        self.error_match = None
        self.write_error_match = None
        self.write_error_codes = (defs.ERR_SLVERR,)
        self.read_error_codes = (defs.ERR_SLVERR,)
        self.answer_at_request = False
        self.hold_all = False
        self.hold_writes = False
        self.hold_match = None
        self.forbidden_lines = set()
        # granules that requests now in flight may have been formed at
        self.granules = set()
        self.reset()

    def reset(self):
        self.schedule = []
        self.held = []
        self.dat_queue = []
        self.rsp_queue = []
        self.read_tags = {}
        self.write_tags = set()
        self.order = 0
        self.read_requests = 0
        self.write_requests = 0
        self.dropped = 0
        self.peak_tags = 0
        self.log = []

    def link_down(self):
        """The link port drops everything in flight in both directions."""
        self.schedule = []
        self.held = []
        self.dat_queue = []
        self.rsp_queue = []
        self.read_tags = {}
        self.write_tags = set()

    def image(self, line):
        if line not in self.images:
            self.images[line] = bytearray(initial_image(self.seed, line))
        return self.images[line]

    def outstanding(self):
        return (sum(len(v) for v in self.read_tags.values()) + len(self.write_tags) + len(self.schedule)
                + len(self.held) + len(self.dat_queue) + len(self.rsp_queue))

    # requests from the device

    def read_sectors(self, cycle, header, link_up):
        if header.opcode != defs.OP_READ_SECTORS:
            raise CheckError(f"cycle {cycle}: opcode {header.opcode:#x} on the request channel")
        if header.partial or header.extra or header.err:
            raise CheckError(f"cycle {cycle}: ReadSectors tag {header.tag} with nonzero reserved fields")
        if header.line in self.forbidden_lines:
            raise CheckError(f"cycle {cycle}: ReadSectors for line {header.line:#x}, whose reads must not use the link")
        if header.tag >= MSHRS:
            raise CheckError(f"cycle {cycle}: ReadSectors tag {header.tag} beyond the MSHRs")
        if not link_up:
            self.dropped += 1
            return None
        if header.tag in self.write_tags:
            raise CheckError(f"cycle {cycle}: ReadSectors on tag {header.tag} while its WriteSectors is outstanding")
        if self.granules and all(granule_mask(header.mask, code) != header.mask for code in self.granules):
            raise CheckError(f"cycle {cycle}: ReadSectors mask {header.mask:#04x} is not whole granules of "
                             f"{' or '.join(str(defs.GRANULE_BYTES[code]) for code in sorted(self.granules))} bytes")
        request = Request(header.tag, header.line, header.mask, cycle)
        if self.answer_at_request:
            request.slots = self._sectors(header.line, header.mask)
        self.log.append(request)
        self.read_tags.setdefault(header.tag, []).append(request)
        self.peak_tags = max(self.peak_tags, len(self.read_tags) + len(self.write_tags))
        self.read_requests += 1
        self._plan(cycle, request)
        return request

    def write_sectors(self, cycle, header, slots, link_up):
        if header.opcode != defs.OP_WRITE_SECTORS:
            raise CheckError(f"cycle {cycle}: opcode {header.opcode:#x} on the write channel")
        if header.extra or header.err or (header.mask == 0 and not header.partial):
            raise CheckError(f"cycle {cycle}: WriteSectors tag {header.tag} with bad fields")
        if header.line in self.forbidden_lines:
            raise CheckError(f"cycle {cycle}: WriteSectors for line {header.line:#x}, whose writes must not use the link")
        expected = defs.popcount(header.mask) + int(header.partial)
        if len(slots) != expected:
            raise CheckError(f"cycle {cycle}: WriteSectors tag {header.tag} mask {header.mask:#04x} "
                             f"partial {int(header.partial)} carries {len(slots)} slots, expected {expected}")
        if not link_up:
            self.dropped += 1
            return None
        if header.tag >= MSHRS:
            raise CheckError(f"cycle {cycle}: WriteSectors tag {header.tag} beyond the MSHRs")
        if header.tag in self.write_tags or self.read_tags.get(header.tag):
            raise CheckError(f"cycle {cycle}: WriteSectors on tag {header.tag}, which is still outstanding")
        request = Request(header.tag, header.line, header.mask, cycle, write=True, partial=header.partial, slots=slots)
        if self.write_error_match is not None and self.write_error_match(request):
            request.err = self.rng.choice(self.write_error_codes)
        else:
            self._apply(header, slots)
        self.write_tags.add(header.tag)
        self.peak_tags = max(self.peak_tags, len(self.read_tags) + len(self.write_tags))
        self.write_requests += 1
        self._plan(cycle, request)
        return request

    def _apply(self, header, slots):
        enables = slots[0] if header.partial else (1 << defs.LINE_BYTES) - 1
        data = slots[1:] if header.partial else slots
        image = self.image(header.line)
        for index, sector in enumerate(defs.mask_sectors(header.mask)):
            sector_bytes = data[index].to_bytes(defs.SECTOR_BYTES, "little")
            for offset in range(defs.SECTOR_BYTES):
                byte = sector * defs.SECTOR_BYTES + offset
                if (enables >> byte) & 1:
                    image[byte] = sector_bytes[offset]

    def _plan(self, cycle, request):
        held = self.hold_writes if request.write else self.hold_all or (self.hold_match and self.hold_match(request))
        if held:
            self.held.append(request)
            return
        self.order += 1
        due = cycle + self.rng.randint(*self.delay)
        heapq.heappush(self.schedule, Scheduled(due, self.order, request))

    def release(self, cycle, which=None):
        """Schedule held answers (all, or those `which` accepts) from now."""
        keep = []
        for request in self.held:
            if which is None or which(request):
                self.order += 1
                heapq.heappush(self.schedule, Scheduled(cycle + self.rng.randint(*self.delay), self.order, request))
            else:
                keep.append(request)
        self.held = keep

    def release_in_order(self, cycle, requests, spacing=1):
        """Schedule the held answers `requests` in the order given, `spacing` cycles apart from the next cycle.
        With `spacing` 0 they all join their queues in the next cycle, still in that order."""
        for position, request in enumerate(requests):
            self.held.remove(request)
            self.order += 1
            heapq.heappush(self.schedule, Scheduled(cycle + 1 + position * spacing, self.order, request))

    def release_at(self, dues):
        """Schedule held answers at the cycles given, as (cycle, request) pairs; answers due in one cycle
        are queued in the order given."""
        for due, request in dues:
            self.held.remove(request)
            self.order += 1
            heapq.heappush(self.schedule, Scheduled(due, self.order, request))

    # answers to the device

    def due(self, cycle):
        """Move answers whose time has come to the DAT and RSP queues."""
        while self.schedule and self.schedule[0].due <= cycle:
            request = heapq.heappop(self.schedule).request
            request.queued = cycle
            if request.write:
                header = Header(opcode=defs.OP_WRITE_DONE, err=request.err, tag=request.tag, line=request.line,
                                mask=request.mask)
                self.rsp_queue.append((header, request))
                continue
            failed = request.line in self.error_lines or (
                request.line in self.random_error_lines and self.rng.random() < self.error_rate) or (
                self.error_match is not None and self.error_match(request))
            if failed:
                codes = self.read_error_codes
                err = codes[0] if len(codes) == 1 else self.rng.choice(codes)
                header = Header(opcode=defs.OP_READ_ERROR, err=err, tag=request.tag, line=request.line,
                                mask=request.mask)
                self.rsp_queue.append((header, request))
                continue
            header = Header(opcode=defs.OP_READ_DATA, tag=request.tag, line=request.line, mask=request.mask)
            slots = request.slots or self._sectors(request.line, request.mask)
            self.dat_queue.append((header, request, slots))

    def _sectors(self, line, mask):
        image = self.image(line)
        return [int.from_bytes(image[16 * s:16 * s + 16], "little") for s in defs.mask_sectors(mask)]

    def cpu_store(self, line, written):
        """A CPU store to the host's copy of the line; `written` maps line offsets to bytes."""
        image = self.image(line)
        for offset, value in written.items():
            image[offset] = value

    def answered(self, request):
        """An answer has been taken by the device."""
        if request.write:
            self.write_tags.discard(request.tag)
            return
        pending = self.read_tags.get(request.tag, [])
        if request in pending:
            pending.remove(request)
        if not pending:
            self.read_tags.pop(request.tag, None)


def data_beats(slots):
    """Split slots into data channel beats: (count, data, last)."""
    beats = []
    for start in range(0, len(slots), defs.SLOTS):
        group = slots[start:start + defs.SLOTS]
        data = 0
        for index, slot in enumerate(group):
            data |= (slot & SLOT_MASK) << (defs.SLOT_W * index)
        beats.append((len(group), data, start + defs.SLOTS >= len(slots)))
    return beats
