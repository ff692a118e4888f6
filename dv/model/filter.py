"""Remote filter, host-request handler and proxy as seen on the link."""

from collections import defaultdict, deque

from . import defs
from .memory import CheckError

GRANTING_ANSWERS = (defs.OP_MEM_READ_DATA, defs.OP_MEM_CLAIM_DONE, defs.OP_MEM_ERROR)


def region_of(line):
    return line // defs.REGION_LINES


class FilterModel:
    """Which GPU-memory lines the remote filter must cover.

    A line is covered from the moment an answer to a MemRead or MemClaim of
    it reaches the host agent, because the device sets the presence bit before
    it answers. It stays covered until the RecallAck that frees its region
    reaches the device. After a device-agent reset the filter is untrusted
    until DeviceFlushDone reaches the device, and it is empty once the host
    has seen the reset.
    """

    def __init__(self):
        self.covered = defaultdict(dict)
        # both agents start in reset, so the filter is untrusted until the first DeviceFlushDone,
        # but it still covers every line, since no host cache held one before
        self.trusted = False
        self.complete = True
        self.recalls = {}
        self.resend_allowed = set()
        self.requests = {}
        self.writes = {}
        self.open_writes = defaultdict(list)
        self.recalls_started = 0
        self.recalls_done = 0
        self.host_requests = 0
        self.answers = 0
        self.write_answers = 0
        self.parked_seen = 0
        self.flush_done_cycle = None
        self.freed_regions = []
        self.writes_open_at_flush_done = []
        # tells whether the home sent a read of the line before a write that may pass it
        self.read_passed_by_write = None
        self.events = []

    # queries

    def covered_since(self, line):
        """Cycle from which the line must be covered, or None."""
        return self.covered.get(region_of(line), {}).get(line)

    def must_hold(self, line, cycle):
        """A lookup accepted at this cycle must answer host-held."""
        if not self.trusted:
            return True
        # two cycles of margin, because the monitor and the GPU model count cycles apart
        since = self.covered_since(line)
        return since is not None and since < cycle - 2

    def regions(self):
        return sum(1 for lines in self.covered.values() if lines)

    def outstanding_requests(self):
        return len(self.requests) + len(self.writes)

    # resets

    def device_reset(self):
        self.trusted = False
        self.complete = False

    def device_session_ended(self):
        # The host takes the device's flits from before its reset, Recalls included, until its own link
        # goes down, and only then abandons the recalls. So the old session's state ends here.
        self.covered.clear()
        self.recalls.clear()
        self.resend_allowed.clear()
        self.requests.clear()
        self.writes.clear()
        self.open_writes.clear()

    def host_session_ended(self):
        # trackers holding host requests are orphaned, and recalls are sent again after bring-up
        self.requests.clear()
        self.writes.clear()
        self.open_writes.clear()
        self.resend_allowed = set(self.recalls)

    # link traffic

    def to_device(self, cycle, packet):
        header = packet.header
        op = header.opcode
        if op in (defs.OP_MEM_READ, defs.OP_MEM_CLAIM):
            if header.tag in self.requests or header.tag in self.writes:
                raise CheckError(f"cycle {cycle}: proxy tag {header.tag} reused while its request is open")
            passed = self.read_passed_by_write is not None and self.read_passed_by_write(header.line)
            if self.open_writes.get(header.line) and not passed:
                earlier = self.open_writes[header.line][0]
                raise CheckError(f"cycle {cycle}: {'MemRead' if op == defs.OP_MEM_READ else 'MemClaim'} tag "
                                 f"{header.tag} of line {header.line:#x} sent before the MemWriteDone of MemWrite tag "
                                 f"{earlier}, which reached the device at cycle {self.writes[earlier][2]}")
            self.requests[header.tag] = (op, header.line, cycle)
            self.host_requests += 1
        elif op == defs.OP_MEM_WRITE:
            if header.tag in self.requests or header.tag in self.writes:
                raise CheckError(f"cycle {cycle}: proxy tag {header.tag} reused while its request is open")
            if header.partial:
                raise CheckError(f"cycle {cycle}: MemWrite tag {header.tag} with a byte-enable slot")
            self.writes[header.tag] = (header.line, header.mask, cycle)
            self.open_writes[header.line].append(header.tag)
            self.host_requests += 1
        elif op == defs.OP_RECALL_ACK:
            recall = self.recalls.pop(header.tag, None)
            if recall is None:
                self.events.append((cycle, "recall_ack_unexpected", header.tag))
                return
            region, _, _ = recall
            self.covered.pop(region, None)
            self.freed_regions.append((cycle, region))
            self.resend_allowed.discard(header.tag)
            self.recalls_done += 1
        elif op == defs.OP_DEVICE_FLUSH_DONE:
            self.trusted = True
            self.complete = True
            self.flush_done_cycle = cycle
            self.writes_open_at_flush_done = sorted(self.writes)

    def to_host(self, cycle, packet):
        header = packet.header
        op = header.opcode
        if op in GRANTING_ANSWERS:
            request = self.requests.pop(header.tag, None)
            if request is None:
                raise CheckError(f"cycle {cycle}: answer {op:#x} tag {header.tag} with no MemRead or MemClaim open")
            request_op, line, _ = request
            if (op == defs.OP_MEM_CLAIM_DONE) != (request_op == defs.OP_MEM_CLAIM):
                raise CheckError(f"cycle {cycle}: answer {op:#x} to request {request_op:#x} tag {header.tag}")
            if op == defs.OP_MEM_READ_DATA and (header.mask != defs.FULL_MASK or header.err):
                raise CheckError(f"cycle {cycle}: MemReadData tag {header.tag} mask {header.mask:#x} err {header.err}")
            if op == defs.OP_MEM_ERROR and header.err == defs.ERR_OK:
                raise CheckError(f"cycle {cycle}: MemError tag {header.tag} with ERR OK")
            lines = self.covered[region_of(line)]
            lines.setdefault(line, cycle)
            self.answers += 1
        elif op == defs.OP_MEM_WRITE_DONE:
            write = self.writes.pop(header.tag, None)
            if write is None:
                raise CheckError(f"cycle {cycle}: MemWriteDone tag {header.tag} with no MemWrite open")
            line = write[0]
            self.open_writes[line].remove(header.tag)
            self.write_answers += 1
        elif op == defs.OP_RECALL:
            region = region_of(header.line)
            if header.line % defs.REGION_LINES:
                raise CheckError(f"cycle {cycle}: Recall tag {header.tag} names line {header.line:#x}, not a region")
            if header.tag in self.recalls and header.tag not in self.resend_allowed:
                raise CheckError(f"cycle {cycle}: Recall tag {header.tag} while its recall is outstanding")
            present = {line - header.line for line in self.covered.get(region, {})}
            missing = [offset for offset in present if not (header.mask >> offset) & 1]
            if missing:
                raise CheckError(f"cycle {cycle}: Recall of region {header.line:#x} mask {header.mask:#04x} leaves "
                                 f"out covered lines {missing}")
            if header.mask == 0:
                raise CheckError(f"cycle {cycle}: Recall tag {header.tag} with an empty mask")
            self.recalls[header.tag] = (region, header.mask, cycle)
            self.resend_allowed.discard(header.tag)
            self.recalls_started += 1

    def check_quiet(self):
        """With the fabric idle, every host request has had its answer."""
        if self.requests or self.writes:
            raise CheckError(f"host requests never answered: reads/claims {sorted(self.requests)}, "
                             f"writes {sorted(self.writes)}")
        if self.recalls:
            raise CheckError(f"recalls never acknowledged: tags {sorted(self.recalls)}")
