"""Expected behaviour of the two agents as seen at the GPU slave and on the link."""

from collections import defaultdict, deque
from dataclasses import dataclass, field

from . import defs
from .axi import Burst, beat_lane_mask, granule_mask, read_beat_data, write_bytes
from .flit import Header
from .memory import CheckError


@dataclass
class ReadRecord:
    number: int
    id: int
    burst: Burst
    cycle: int
    accepted: bool
    bound: object = None
    may_fail: bool = False
    must_fail: bool = False
    beats: list = field(default_factory=list)
    done: bool = False
    done_cycle: int = None
    poison_mark: tuple = (False, 0)


@dataclass
class WriteRecord:
    number: int
    id: int
    burst: Burst
    cycle: int
    accepted: bool
    handle: object = None
    beats: list = field(default_factory=list)
    may_fail: bool = False
    must_fail: bool = False
    refused: bool = False
    done: bool = False
    poison_mark: tuple = (False, 0)


class GpuPortModel:
    """Scoreboard of the device agent's AXI4 slave.

    Reads are checked beat by beat (per-ID order, no interleaving inside a
    burst, lanes outside the beat zero, RLAST) and as a whole against the
    memory model. Writes enter the memory model's order at AW and are
    performed at B.
    """

    def __init__(self, memory, coverage=None):
        self.memory = memory
        self.coverage = coverage
        self.reads = defaultdict(deque)
        self.writes = defaultdict(deque)
        self.write_data_queue = deque()
        self.open_reads = defaultdict(list)
        self.read_count = 0
        self.write_count = 0
        self.reads_done = 0
        self.writes_done = 0
        self.slverr_reads = 0
        self.slverr_writes = 0
        self.r_burst_id = None
        self.link_state = "up"
        self.last_progress = 0
        self.granule = 0
        self.sectors_beyond_need = 0
        self.rejected_reads = 0
        self.finished_reads = []

    # link state as the test sees it

    def link_disrupted(self):
        """From a peer reset until the device reports the link up again."""
        self.link_state = "disrupted"
        for queue in self.reads.values():
            for record in queue:
                record.may_fail = True
        for queue in self.writes.values():
            for record in queue:
                record.may_fail = True

    def link_restored(self, cycle=0):
        self.link_state = "up"
        self.restored_cycle = cycle

    def device_reset(self):
        """Outstanding transactions vanish with the slave's reset."""
        for queue in self.writes.values():
            for record in queue:
                if record.handle is not None:
                    self.memory.fail_write(record.handle)
        self.reads.clear()
        self.writes.clear()
        self.write_data_queue.clear()
        self.open_reads.clear()
        self.r_burst_id = None

    # reads

    def ar(self, cycle, arid, burst):
        self.read_count += 1
        record = ReadRecord(self.read_count, arid, burst, cycle, burst.accepted())
        line = burst.line
        if record.accepted:
            bound = self.memory.bound_now(line)
            entry = self.memory.order(line)
            for other in self.open_reads[line]:
                if other.cycle > entry.last_write_open:
                    bound.low_index = min(bound.low_index, other.bound.low_index)
            record.bound = bound
            record.poison_mark = self.memory.poison_mark(line)
            self.open_reads[line].append(record)
            if granule_mask(burst.sector_mask(), self.granule) != burst.sector_mask():
                self.sectors_beyond_need += 1
            if self.link_state != "up":
                record.may_fail = True
        else:
            self.rejected_reads += 1
        self.reads[arid].append(record)
        if self.coverage:
            self.coverage.read(burst, record.accepted)
        return record

    def r(self, cycle, rid, rdata, rresp, rlast):
        self.last_progress = cycle
        if self.r_burst_id is not None and rid != self.r_burst_id:
            raise CheckError(f"cycle {cycle}: R beat of ID {rid:#x} inside the burst of ID {self.r_burst_id:#x}")
        queue = self.reads.get(rid)
        if not queue:
            raise CheckError(f"cycle {cycle}: R beat for ID {rid:#x} with no read outstanding")
        record = queue[0]
        record.beats.append((rdata, rresp))
        beats_expected = record.burst.beats
        index = len(record.beats) - 1
        if bool(rlast) != (index == beats_expected - 1):
            raise CheckError(f"cycle {cycle}: ID {rid:#x} read {record.number}: RLAST {rlast} on beat {index} of {beats_expected}")
        self.r_burst_id = None if rlast else rid
        if rlast:
            queue.popleft()
            self._finish_read(cycle, record)

    def _finish_read(self, cycle, record):
        record.done = True
        record.done_cycle = cycle
        self.reads_done += 1
        self.finished_reads.append(record)
        if record.accepted:
            self.open_reads[record.burst.line].remove(record)
        responses = {resp for _, resp in record.beats}
        failed = responses != {defs.RESP_OKAY}
        what = f"cycle {cycle}: read {record.number} ID {record.id:#x} addr {record.burst.addr:#x} len {record.burst.len} size {record.burst.size} burst {record.burst.burst}"
        if not record.accepted:
            if responses != {defs.RESP_SLVERR}:
                raise CheckError(f"{what}: rejected burst answered {sorted(responses)}, expected SLVERR on every beat")
            self.slverr_reads += 1
            return
        if failed:
            if responses != {defs.RESP_SLVERR}:
                raise CheckError(f"{what}: responses {sorted(responses)}")
            if self.memory.poisoned_since(record.burst.line, record.poison_mark):
                self.slverr_reads += 1
                return
            if not record.may_fail:
                raise CheckError(f"{what}: SLVERR with the link up (AR accepted at cycle {record.cycle}, "
                                 f"link seen up at cycle {getattr(self, 'restored_cycle', 0)})")
            self.slverr_reads += 1
            if self.coverage:
                self.coverage.read_error(record)
            return
        if record.must_fail:
            raise CheckError(f"{what}: OKAY where SLVERR was required")
        lanes = record.burst.beat_lanes()
        base = record.burst.line << defs.LINE_SHIFT
        observed = {}
        for beat, (rdata, _) in enumerate(record.beats):
            outside = rdata & ~beat_lane_mask(lanes[beat])
            if outside:
                raise CheckError(f"{what}: beat {beat} has data outside its lanes")
            for byte, lane in lanes[beat]:
                value = (rdata >> (8 * lane)) & 0xFF
                offset = byte - base
                if offset in observed and observed[offset] != value:
                    raise CheckError(f"{what}: byte {offset} differs between beats")
                observed[offset] = value
        self.memory.check(record.bound, observed, what)

    # writes

    def aw(self, cycle, awid, burst):
        self.write_count += 1
        record = WriteRecord(self.write_count, awid, burst, cycle, burst.accepted())
        if record.accepted:
            record.handle = self.memory.open_write(record, burst.line, cycle)
            record.poison_mark = self.memory.poison_mark(burst.line)
            if self.link_state != "up":
                record.may_fail = True
        self.writes[awid].append(record)
        self.write_data_queue.append(record)
        return record

    def w(self, cycle, wdata, wstrb, wlast):
        if not self.write_data_queue:
            raise CheckError(f"cycle {cycle}: W beat before its AW was accepted")
        record = self.write_data_queue[0]
        record.beats.append((wdata, wstrb))
        if len(record.beats) == record.burst.beats:
            self.write_data_queue.popleft()
            written = write_bytes(record.burst, record.beats)
            if record.handle is not None:
                self.memory.write_data(record.handle, written)
            if self.coverage:
                self.coverage.write(record.burst, record.accepted, written)

    def write_refused(self, record):
        """A write that the host refuses: it is never performed, and its B must be SLVERR."""
        record.refused = True
        record.may_fail = True
        record.must_fail = True
        if record.handle is not None:
            self.memory.drop_write(record.handle)

    def b(self, cycle, bid, bresp):
        self.last_progress = cycle
        queue = self.writes.get(bid)
        if not queue:
            raise CheckError(f"cycle {cycle}: B for ID {bid:#x} with no write outstanding")
        record = queue.popleft()
        record.done = True
        self.writes_done += 1
        what = f"cycle {cycle}: write {record.number} ID {bid:#x} addr {record.burst.addr:#x}"
        if len(record.beats) != record.burst.beats:
            raise CheckError(f"{what}: B before all W beats were sent")
        if not record.accepted:
            if bresp != defs.RESP_SLVERR:
                raise CheckError(f"{what}: rejected burst answered {bresp}, expected SLVERR")
            self.slverr_writes += 1
            return
        if bresp == defs.RESP_OKAY:
            if record.must_fail:
                raise CheckError(f"{what}: OKAY where SLVERR was required")
            self.memory.commit_write(record.handle)
            return
        poisoned = self.memory.poisoned_since(record.burst.line, record.poison_mark)
        if bresp != defs.RESP_SLVERR or not (record.may_fail or poisoned):
            raise CheckError(f"{what}: response {bresp} with the link up")
        self.slverr_writes += 1
        if not record.refused:
            self.memory.fail_write(record.handle)

    def outstanding(self):
        return sum(len(q) for q in self.reads.values()) + sum(len(q) for q in self.writes.values())


@dataclass
class LinkRequest:
    line: int
    mask: int
    bound: object
    cycle: int


class LinkScoreboard:
    """Pairs requests and answers on the link.

    Every ReadSectors gets exactly one ReadData or ReadError with exactly its
    sectors, follow-ups of one tag have disjoint masks, and ReadData carries
    sectors of one version of the line no older than the request.
    """

    def __init__(self, memory, coverage=None):
        self.memory = memory
        self.coverage = coverage
        self.reset()

    def reset(self):
        self.reads = defaultdict(list)
        self.writes = defaultdict(deque)
        self.read_requests = 0
        self.read_answers = 0
        self.sectors_delivered = 0
        self.write_requests = 0
        self.write_answers = 0

    def link_down(self):
        self.reads.clear()
        self.writes.clear()

    def to_host(self, cycle, packet):
        header = packet.header
        if header.opcode == defs.OP_READ_SECTORS:
            outstanding = self.reads[header.tag]
            if header.mask == 0:
                raise CheckError(f"cycle {cycle}: ReadSectors tag {header.tag} with an empty mask")
            for request in outstanding:
                if request.line != header.line:
                    raise CheckError(f"cycle {cycle}: tag {header.tag} reused for line {header.line:#x} while line {request.line:#x} is outstanding")
                if request.mask & header.mask:
                    raise CheckError(f"cycle {cycle}: tag {header.tag} asks sectors {request.mask & header.mask:#04x} twice")
            # a request may belong to a read accepted before a pending write, so it need not see it
            bound = self.memory.bound_now(header.line, include_pending=False)
            outstanding.append(LinkRequest(header.line, header.mask, bound, cycle))
            self.read_requests += 1
            if self.coverage:
                self.coverage.link_request(header, bool(outstanding[:-1]))
        elif header.opcode == defs.OP_WRITE_SECTORS:
            self.writes[header.tag].append((header, packet, cycle))
            self.write_requests += 1

    def to_device(self, cycle, packet):
        header = packet.header
        if header.opcode in (defs.OP_READ_DATA, defs.OP_READ_ERROR):
            outstanding = self.reads.get(header.tag) or []
            match = [r for r in outstanding if r.mask == header.mask]
            if not match:
                raise CheckError(f"cycle {cycle}: answer {header.opcode:#x} tag {header.tag} mask {header.mask:#04x} matches no outstanding ReadSectors "
                                 f"({[hex(r.mask) for r in outstanding]})")
            request = match[0]
            outstanding.remove(request)
            self.read_answers += 1
            if header.opcode == defs.OP_READ_DATA:
                if header.err:
                    raise CheckError(f"cycle {cycle}: ReadData tag {header.tag} with ERR {header.err}")
                observed = {}
                for sector, data in packet.sectors().items():
                    for index, value in enumerate(data):
                        observed[16 * sector + index] = value
                self.sectors_delivered += defs.popcount(header.mask)
                self.memory.check(request.bound, observed, f"cycle {cycle}: ReadData tag {header.tag} line {request.line:#x}")
            elif header.err == defs.ERR_OK:
                raise CheckError(f"cycle {cycle}: ReadError tag {header.tag} with ERR OK")
        elif header.opcode == defs.OP_WRITE_DONE:
            queue = self.writes.get(header.tag)
            if not queue:
                raise CheckError(f"cycle {cycle}: WriteDone tag {header.tag} with no WriteSectors outstanding")
            queue.popleft()
            self.write_answers += 1

    def outstanding(self):
        return sum(len(v) for v in self.reads.values()) + sum(len(v) for v in self.writes.values())


def header_of(opcode, **fields):
    return Header(opcode=opcode, **fields)
