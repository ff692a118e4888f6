"""Per-line write order of CPU memory and the read rule checked against it."""

import random
from dataclasses import dataclass, field

from . import defs


class CheckError(AssertionError):
    pass


def initial_image(seed, line):
    rng = random.Random((seed << 48) ^ line)
    return bytes(rng.getrandbits(8) for _ in range(defs.LINE_BYTES))


@dataclass
class PendingWrite:
    key: object
    line: int
    written: dict = None
    committed_index: int = None
    failed: bool = False


@dataclass
class ReadBound:
    """Oldest point of a line's order that a read may return."""
    line: int
    low_index: int
    must_include: PendingWrite = None


@dataclass
class LineOrder:
    versions: list
    pending: list = field(default_factory=list)
    uncertain: bool = False
    poisoned: bool = False
    poisonings: int = 0
    last_write_open: int = -1

    @property
    def latest(self):
        return len(self.versions) - 1


class MemoryModel:
    """Write order of every line, with GPU writes pending between AW and B.

    Two GPU writes to one line are performed in AW order, so the writes that
    may already be performed at any moment are a prefix of the pending list.
    A CPU store that is performed while GPU writes to its line are pending
    cannot be placed in that order, so the line becomes uncertain and its
    reads are no longer compared.
    """

    def __init__(self, seed):
        self.seed = seed
        self.lines = {}
        self.conflicts = 0

    def order(self, line):
        entry = self.lines.get(line)
        if entry is None:
            entry = LineOrder(versions=[initial_image(self.seed, line)])
            self.lines[line] = entry
        return entry

    def image(self, line):
        return self.order(line).versions[-1]

    def store(self, line, written):
        """A CPU store is performed now. `written` maps line offsets to byte values."""
        entry = self.order(line)
        if entry.pending:
            entry.uncertain = True
            self.conflicts += 1
        image = bytearray(entry.versions[-1])
        for offset, value in written.items():
            image[offset] = value
        entry.versions.append(bytes(image))

    def open_write(self, key, line, cycle=0):
        entry = self.order(line)
        write = PendingWrite(key=key, line=line)
        entry.pending.append(write)
        entry.last_write_open = cycle
        return write

    def write_data(self, write, written):
        write.written = dict(written)

    def commit_write(self, write):
        """B OKAY: the write and every earlier pending write of its line are performed."""
        entry = self.order(write.line)
        if write.committed_index is not None:
            return
        if write not in entry.pending:
            raise CheckError(f"line {write.line:#x}: B for a write that is not pending")
        while entry.pending:
            head = entry.pending.pop(0)
            if head.written is None:
                raise CheckError(f"line {write.line:#x}: write done before its data was sent")
            image = bytearray(entry.versions[-1])
            for offset, value in head.written.items():
                image[offset] = value
            entry.versions.append(bytes(image))
            head.committed_index = entry.latest
            if head is write:
                break

    def fail_write(self, write):
        """B SLVERR after the request may have reached the host: the write may or may not be performed."""
        entry = self.order(write.line)
        if write in entry.pending:
            entry.pending.remove(write)
        write.failed = True
        entry.uncertain = True

    def drop_write(self, write):
        """A write answered SLVERR without touching the link."""
        entry = self.order(write.line)
        if write in entry.pending:
            entry.pending.remove(write)
        write.failed = True

    def poison(self, line):
        entry = self.order(line)
        entry.poisoned = True
        entry.poisonings += 1

    def poison_mark(self, line):
        entry = self.order(line)
        return entry.poisoned, entry.poisonings

    def poisoned_since(self, line, mark):
        """Whether the line was poisoned at any time since `mark` was taken. The
        home may answer a GPU request with POISON and have the poison cleared by a
        CPU store before the R or B reaches the slave."""
        entry = self.order(line)
        was_poisoned, poisonings = mark
        return was_poisoned or entry.poisoned or entry.poisonings != poisonings

    def bound_now(self, line, include_pending=True):
        """Bound of a read that starts now. A GPU read must see every write whose
        AW is already accepted; a copy held in the fabric need not."""
        entry = self.order(line)
        must_include = entry.pending[-1] if include_pending and entry.pending else None
        return ReadBound(line=line, low_index=entry.latest, must_include=must_include)

    def candidates(self, bound):
        """Line images a read with this bound may return, oldest first."""
        entry = self.order(bound.line)
        low = bound.low_index
        required = 0
        if bound.must_include is not None:
            write = bound.must_include
            if write.committed_index is not None:
                low = max(low, write.committed_index)
            elif write.failed:
                pass
            else:
                required = entry.pending.index(write) + 1
        images = []
        if required == 0:
            images.extend(entry.versions[low:])
        image = bytearray(entry.versions[-1])
        for position, pending in enumerate(entry.pending, start=1):
            if pending.written is None:
                break
            for offset, value in pending.written.items():
                image[offset] = value
            if position >= required:
                images.append(bytes(image))
        return images

    def check(self, bound, observed, what):
        """`observed` maps line offsets to bytes. Returns the matching version or raises."""
        entry = self.order(bound.line)
        if entry.uncertain or entry.poisoned:
            return None
        images = self.candidates(bound)
        for image in reversed(images):
            if all(image[offset] == value for offset, value in observed.items()):
                return image
        newest = images[-1] if images else entry.versions[-1]
        wrong = sorted(offset for offset, value in observed.items() if newest[offset] != value)
        raise CheckError(
            f"{what}: line {bound.line:#x} matches none of {len(images)} allowed versions; "
            f"against the newest, bytes {wrong[:8]} differ "
            f"(seen {[observed[o] for o in wrong[:4]]}, expected {[newest[o] for o in wrong[:4]]})")
