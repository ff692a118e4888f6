"""Reference model of the remote filter, stepped from what its ports show."""

import bisect
from dataclasses import dataclass, field

from model import defs
from model.flit import Header

WAYS = 8
RECALL_TRACKERS = 32
LOOKUP_LATENCY = 8
GRANTED, PARKED, UNCOVERED = 0, 1, 2
RESULT_NAMES = ("GRANTED", "PARKED", "UNCOVERED", "3")

# Cycles by which a decision in the pipeline may lag an event the model has
# already applied (a way freed, a victim picked). Only these races are forgiven.
RACE_CYCLES = 8

# The set clear after reset takes one cycle a set, from a start the ports do not show exactly
CLEAR_SLACK = 8


class FilterError(AssertionError):
    pass


def region_of(line):
    return line >> 3


@dataclass
class Entry:
    region: int
    presence: int = 0
    recalling: bool = False
    recall: int = -1
    snap_cycle: int = -1
    inserted: int = 0


@dataclass
class Recall:
    tag: int
    region: int
    snap_cycle: int
    mask: int = 0
    drain: bool = False
    offered: int = -1
    delivered: bool = False
    deliveries: int = 0
    lost: bool = False


@dataclass
class Operation:
    tracker: int
    line: int
    write: bool
    accepted: int
    result: int = -1
    result_cycle: int = -1


@dataclass
class Lookup:
    ident: int
    line: int
    accepted: int
    hops_before: int
    answer: int = -1
    answered: int = -1


@dataclass
class Drain:
    first: int
    limit: int
    accepted: int
    regions: set = field(default_factory=set)
    recalled: set = field(default_factory=set)


class FilterModel:
    def __init__(self, entries):
        self.entries = entries
        self.sets = entries // WAYS
        self.reset(0)

    def set_of_region(self, region):
        return region % self.sets

    def set_of_line(self, line):
        return self.set_of_region(region_of(line))

    def reset(self, cycle):
        self.regions = {}
        self.recalls = {}
        self.trusted = False
        self.trusted_cycle = None
        self.flush_cycle = None
        self.clear_end = cycle + self.sets
        self.reset_cycle = cycle
        # line -> sorted list of (cycle, held); a set is in effect after its hop's acceptance cycle
        # and a clear after its RecallAck's cycle
        self.history = {}
        self.operations = []
        self.hops_accepted = 0
        self.hops_resolved = 0
        self.lookups = []
        self.frees = {}
        self.snaps = {}
        self.doubts = []
        self.drain = None
        self.duplicate_acks = 0
        self.counts = dict(recall=0, recall_done=0, parked=0)
        self.events = []

    # Queries

    def set_count(self, set_index):
        return sum(1 for region in self.regions if self.set_of_region(region) == set_index)

    def busy_recalls(self):
        return len(self.recalls)

    def held_lines(self):
        lines = []
        for entry in self.regions.values():
            lines.extend((entry.region << 3) | bit for bit in range(8) if (entry.presence >> bit) & 1)
        return lines

    def covered(self, line):
        entry = self.regions.get(region_of(line))
        return entry is not None and (entry.presence >> (line & 7)) & 1

    def recent_free(self, set_index, cycle):
        return any(cycle - RACE_CYCLES <= free <= cycle for free in self.frees.get(set_index, ()))

    def held_at(self, line, cycle):
        """Expected host-held for a lookup accepted at `cycle`: True, False, or None when either is legal."""
        if self.trust_unsure(cycle) or cycle == self.trusted_cycle:
            return None
        if self.trusted_cycle is None or cycle < self.trusted_cycle:
            return True
        changes = self.history.get(line, [])
        index = bisect.bisect_left(changes, (cycle, False))
        if index < len(changes) and changes[index][0] == cycle:
            return None
        return changes[index - 1][1] if index else False

    def freed_within(self, line, cycle, window):
        """The cycle of a RecallAck that cleared the line in the `window` cycles before `cycle`, or None."""
        for when, held in reversed(self.history.get(line, [])):
            if when < cycle:
                return when if not held and cycle - when <= window else None
        return None

    def _mark(self, line, cycle, held):
        bisect.insort(self.history.setdefault(line, []), (cycle, held))

    # Host operations

    def hop_accepted(self, tracker, line, write, cycle):
        operation = Operation(tracker, line, write, cycle)
        self.operations.append(operation)
        self.hops_accepted += 1
        return operation

    def hop_result(self, tracker, result, cycle):
        if not self.operations:
            raise FilterError(f"m_hop result {RESULT_NAMES[result]} for tracker {tracker} with no operation taken")
        operation = self.operations.pop(0)
        self.hops_resolved += 1
        if tracker != operation.tracker:
            raise FilterError(f"m_hop tracker {tracker}, expected {operation.tracker} (results come in "
                              f"operation order)")
        operation.result = result
        operation.result_cycle = cycle
        line = operation.line
        region = region_of(line)
        set_index = self.set_of_region(region)
        entry = self.regions.get(region)
        what = f"{'MemWrite' if operation.write else 'insert'} of line {line:#x} (region {region:#x}, set {set_index})"

        if result == PARKED:
            self.counts["parked"] += 1

        if operation.write:
            if result == PARKED:
                raise FilterError(f"{what} PARKED, but a MemWrite is never parked")
            if result not in (GRANTED, UNCOVERED):
                raise FilterError(f"{what}: result {result}")
            untrusted = self.trusted_cycle is None or cycle <= self.trusted_cycle
            accepted_untrusted = self.trusted_cycle is None or operation.accepted <= self.trusted_cycle
            if untrusted:
                if result != GRANTED:
                    raise FilterError(f"{what} UNCOVERED while the filter is untrusted")
                self.events.append("write_untrusted")
                return operation
            if accepted_untrusted:
                return operation
            expected = GRANTED if self.covered(line) else UNCOVERED
            if result != expected and not self.recent_free(set_index, cycle):
                raise FilterError(f"{what} {RESULT_NAMES[result]}, expected {RESULT_NAMES[expected]} "
                                  f"(line {'covered' if self.covered(line) else 'not covered'})")
            self.events.append("write_uncovered" if result == UNCOVERED else "write_covered")
            return operation

        if result == UNCOVERED:
            raise FilterError(f"{what} UNCOVERED, which only a MemWrite may get")
        if result == GRANTED:
            if entry is None:
                if self.set_count(set_index) >= WAYS:
                    raise FilterError(f"{what} GRANTED into a full set (its entries: "
                                      f"{self.describe_set(set_index)})")
                entry = Entry(region, inserted=cycle)
                self.regions[region] = entry
                self.events.append("insert")
            elif entry.recalling:
                if entry.snap_cycle < cycle:
                    raise FilterError(f"{what} GRANTED at cycle {cycle} after the region was taken by recall "
                                      f"{entry.recall} at cycle {entry.snap_cycle}")
                self.events.append("granted_in_snap_cycle")
                self.recalls[entry.recall].mask |= 1 << (line & 7)
            entry.presence |= 1 << (line & 7)
            self._mark(line, operation.accepted, True)
            return operation

        if result != PARKED:
            raise FilterError(f"{what}: result {result}")
        if entry is not None and entry.recalling:
            self.events.append("parked_recalling")
        elif entry is not None:
            # a victim pick or a drain step decided ahead of this operation may show its snap later
            self.doubts.append((cycle + RACE_CYCLES, region, cycle, what))
        elif self.set_count(set_index) >= WAYS:
            self.events.append("parked_full")
        elif not self.recent_free(set_index, cycle):
            raise FilterError(f"{what} PARKED, but its set has a free way ({self.set_count(set_index)} of "
                              f"{WAYS} taken) and the region is not recalling")
        return operation

    def describe_set(self, set_index):
        return ", ".join(f"{e.region:#x}{'R' if e.recalling else ''}/{e.presence:02x}"
                         for e in self.regions.values() if self.set_of_region(e.region) == set_index)

    # Recalls

    def snap(self, tag, region, cycle):
        if tag in self.recalls:
            raise FilterError(f"m_snap of region {region:#x} on recall tracker {tag}, which is still busy with "
                              f"region {self.recalls[tag].region:#x}")
        entry = self.regions.get(region)
        if entry is None:
            raise FilterError(f"m_snap of region {region:#x}, which has no entry")
        if entry.recalling:
            raise FilterError(f"m_snap of region {region:#x}, which is already recalling (tracker {entry.recall})")
        set_index = self.set_of_region(region)
        drain = self.drain is not None and self.drain.first <= region < self.drain.limit
        if not drain and self.set_count(set_index) < WAYS:
            raise FilterError(f"m_snap of region {region:#x} as a victim, but set {set_index} has a free way "
                              f"and no drain covers it")
        entry.recalling = True
        entry.recall = tag
        entry.snap_cycle = cycle
        self.recalls[tag] = Recall(tag, region, cycle, entry.presence, drain)
        self.snaps.setdefault(region, []).append(cycle)
        self.counts["recall"] += 1
        self.events.append("drain_recall" if drain else "victim_recall")
        return self.recalls[tag]

    def check_recall_header(self, value):
        header = Header.decode(value)
        recall = self.recalls.get(header.tag)
        if header.opcode != defs.OP_RECALL:
            raise FilterError(f"m_recall opcode {header.opcode:#x}, expected Recall")
        if recall is None:
            raise FilterError(f"Recall with tag {header.tag}, a recall tracker with no region")
        if header.line != recall.region << 3:
            raise FilterError(f"Recall tag {header.tag} names line {header.line:#x}, expected region "
                              f"{recall.region:#x} (line {recall.region << 3:#x})")
        if header.mask != recall.mask:
            raise FilterError(f"Recall of region {recall.region:#x} has mask {header.mask:#04x}, but the lines "
                              f"granted in it are {recall.mask:#04x}")
        if header.err or header.partial or header.extra:
            raise FilterError(f"Recall header has nonzero ERR, PARTIAL or reserved bits: {value:#034x}")
        return recall

    def recall_ack(self, tag, cycle):
        """A RecallAck taken at `cycle`. Returns the freed set, or None for a duplicate."""
        recall = self.recalls.get(tag)
        if recall is None or not recall.delivered:
            self.duplicate_acks += 1
            self.events.append("duplicate_ack")
            return None
        del self.recalls[tag]
        entry = self.regions.pop(recall.region)
        if self.drain is not None:
            self.drain.recalled.add(recall.region)
        for bit in range(8):
            if (entry.presence >> bit) & 1:
                self._mark((recall.region << 3) | bit, cycle, False)
        set_index = self.set_of_region(recall.region)
        self.frees.setdefault(set_index, []).append(cycle)
        self.counts["recall_done"] += 1
        return set_index

    def link_down(self):
        """Recalls already sent are sent again once the link is up."""
        for recall in self.recalls.values():
            recall.lost = recall.lost or recall.delivered
            recall.delivered = False
            recall.deliveries = 0

    # Trust and drains

    def flush_done(self, cycle):
        """The filter is trusted once DeviceFlushDone has come and the sets are cleared."""
        if self.flush_cycle is None:
            self.flush_cycle = cycle
            self.trusted_cycle = max(cycle, self.clear_end)
        self.trusted = True

    def trust_unsure(self, cycle):
        """Lookups near the end of the set clear may see the filter trusted or not."""
        return (self.trusted_cycle is not None and self.trusted_cycle != self.flush_cycle
                and abs(cycle - self.trusted_cycle) <= CLEAR_SLACK)

    def drain_start(self, first, limit, cycle):
        if self.drain is not None:
            raise FilterError("drain taken while another is running")
        regions = {region for region in self.regions if first <= region < limit}
        self.drain = Drain(first, limit, cycle, regions)

    def drain_done(self):
        if self.drain is None:
            raise FilterError("m_drain_done with no drain running")
        # Regions inserted after the drain started may stay; those present at its start must have been recalled
        left = sorted(self.drain.regions - self.drain.recalled)
        if left:
            raise FilterError(f"m_drain_done while regions {', '.join(f'{r:#x}' for r in left[:6])} of "
                              f"[{self.drain.first:#x}, {self.drain.limit:#x}), held at its start, were never "
                              f"recalled")
        self.drain = None

    # Deferred checks

    def settle(self, cycle):
        """Resolve the races whose window has closed."""
        still = []
        for deadline, region, parked, what in self.doubts:
            snapped = any(parked - RACE_CYCLES <= snap <= parked + RACE_CYCLES for snap in self.snaps.get(region, ()))
            if snapped:
                self.events.append("parked_behind_snap")
                continue
            if cycle < deadline:
                still.append((deadline, region, parked, what))
                continue
            raise FilterError(f"{what} PARKED at cycle {parked} while the region was valid and no recall took it")
        self.doubts = still
