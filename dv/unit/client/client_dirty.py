"""Where each dirty sector the client sends on the fabric came from."""

from dv.model import defs


class DirtyLedgerError(AssertionError):
    pass


def half_mask(half, nibble):
    return (nibble & 0xF) << (4 * half)


class DirtyLedger:
    """Sectors of each line that the client may hold dirty.

    A sector may be dirty once a GPU write of it was taken at the link, or a
    RdUnique fill brought it with its dirty bit set. When the client gives the
    line up (a WriteBack, or a SnpResp with state I) the set starts again from
    the writes still outstanding, which may land after the give-up. The set at
    each give-up is kept as `closed` until the home's next Comp of the line,
    because a WriteBack or snoop data of that older copy may still follow.
    """

    def __init__(self):
        self.reset()
        self.checked = 0

    def reset(self):
        self.allowed = {}
        self.closed = {}
        self.writes = {}
        self.writebacks = {}

    def _live_writes(self, line, board):
        mask = 0
        for tag, (write_line, write_mask) in list(self.writes.items()):
            if tag not in board.writes and tag not in board.orphan_writes:
                del self.writes[tag]
            elif write_line == line:
                mask |= write_mask
        return mask

    def _permitted(self, line):
        mask = self.allowed.get(line, 0) | self.closed.get(line, 0)
        for wb_line, wb_mask in self.writebacks.values():
            if wb_line == line:
                mask |= wb_mask
        return mask

    def _give_up(self, line, board):
        self.closed[line] = self.closed.get(line, 0) | self.allowed.get(line, 0)
        self.allowed[line] = self._live_writes(line, board)

    # GPU side

    def write_taken(self, tag, line, mask):
        self.writes[tag] = (line, mask)
        self.allowed[line] = self.allowed.get(line, 0) | mask

    # Home to client

    def comp(self, line):
        self.closed.pop(line, None)

    def fill(self, beat):
        if beat.dirty:
            self.allowed[beat.line] = self.allowed.get(beat.line, 0) | half_mask(beat.half, beat.dirty)

    def writeback_acked(self, txn):
        self.writebacks.pop(txn, None)

    # Client to home

    def writeback(self, txn, line, mask, board):
        self._check(line, mask, f"WriteBack txn {txn:#x}")
        self.writebacks[txn] = (line, mask)
        self._give_up(line, board)

    def snoop_response(self, line, state, board):
        if state == defs.MOESI_I:
            self._give_up(line, board)

    def snoop_data(self, beat):
        self._check(beat.line, half_mask(beat.half, beat.sectors | beat.dirty),
                    f"snoop data txn {beat.txn:#x} half {beat.half}")

    def _check(self, line, mask, what):
        self.checked += 1
        extra = mask & ~self._permitted(line)
        if extra:
            raise DirtyLedgerError(
                f"{what} of line {line:#x} sends sectors {extra:#04x} as dirty, which no GPU write "
                f"and no dirty fill gave the client since it last gave the line up "
                f"(dirty may be {self._permitted(line):#04x})")
