"""What the host agent's client cache holds, as far as its fabric traffic shows, to predict hits and misses."""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dv.model import defs

I, S, E, O, M = defs.MOESI_I, defs.MOESI_S, defs.MOESI_E, defs.MOESI_O, defs.MOESI_M
CLIENT_WAYS = 8
YES, NO, MAYBE = "yes", "no", "maybe"


@dataclass
class LineView:
    present: str = NO
    exclusive: bool = False
    dirty: bool = False
    # sectors valid for certain while present, and those that may be valid
    low: int = 0
    high: int = 0


class ClientView:
    """Per line: whether the client holds it, in E or M or not, and bounds on its valid sectors.

    The view follows the client's fabric traffic: requests and their Comps,
    WriteBacks and the state in every SnpResp. A clean victim leaves without a
    message, so after a miss that may have taken a way from other lines of a
    full set, the clean ones among them become MAYBE until a request or a
    snoop shows where they are.
    """

    def __init__(self, env, sets):
        self.env = env
        self.sets = sets
        self.lines = {}
        self.requests = []
        self.comps = {}
        self.writebacks = []
        self.txn_lines = {}
        cocotb.start_soon(self.run())

    def line(self, line):
        return self.lines.setdefault(line, LineView())

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.host_rst_n.value):
                continue
            if int(dut.m_fab_req_valid.value):
                op = int(dut.m_fab_req_op.value)
                line = int(dut.m_fab_req_line.value)
                if op in (defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE):
                    self.requests.append((op, line))
                    self.txn_lines[int(dut.m_fab_req_txn.value)] = line
                elif op == defs.FAB_WRITE_BACK:
                    self.writebacks.append(line)
                    self.line(line).present = NO
            if int(dut.m_fab_rsp_valid.value) and int(dut.m_fab_rsp_op.value) == defs.FAB_SNP_RESP:
                self.snooped(int(dut.m_fab_rsp_line.value), int(dut.m_fab_rsp_state.value))
            if int(dut.s_fab_rsp_valid.value) and int(dut.s_fab_rsp_op.value) == defs.FAB_COMP:
                line = self.txn_lines.get(int(dut.s_fab_rsp_txn.value))
                self.comps[line] = (int(dut.s_fab_rsp_state.value), int(dut.s_fab_rsp_mask.value),
                                    int(dut.s_fab_rsp_err.value))

    def snooped(self, line, state):
        view = self.line(line)
        if state == I:
            view.present = NO
            return
        view.present = YES
        view.exclusive = False
        view.dirty = state == O

    # prediction

    def predict_read(self, line, mask):
        view = self.line(line)
        if view.present == YES and mask & ~view.low == 0:
            return "read_hit"
        if view.present == NO or mask & ~view.high:
            return "miss"
        return None

    def predict_write(self, line, partial):
        view = self.line(line)
        if view.present == YES and view.exclusive and partial & ~view.low == 0:
            return "write_hit"
        if view.present == NO or (view.present == YES and not view.exclusive) or partial & ~view.high:
            return "miss"
        return None

    # one GPU request at a time

    def start(self):
        self.requests = []
        self.comps = {}
        self.writebacks = []

    def finish(self, line, mask, write):
        """After the request and its fabric traffic are over: what it was, by the fabric, and the new view."""
        view = self.line(line)
        before = view.present
        missed = [op for op, requested in self.requests if requested == line]
        if len(self.requests) != len(missed) or len(missed) > 1:
            raise AssertionError(f"one GPU request of line {line:#x} sent {self.requests} to the home")
        if not missed:
            view.present = YES
            view.low |= mask
            view.high |= mask
            if write:
                view.exclusive = True
                view.dirty = True
            return "write_hit" if write else "read_hit"

        state, filled, err = self.comps.get(line, (None, 0, 0))
        if state is None or err:
            raise AssertionError(f"miss of line {line:#x}: Comp {self.comps.get(line)}")
        kept = before == YES
        view.low = (view.low if kept else 0) | filled | (mask if write else 0)
        view.high = (view.high if before != NO else 0) | filled | (mask if write else 0)
        view.present = YES
        view.exclusive = write or state in (E, M)
        view.dirty = (view.dirty and before != NO) or write or state in (O, M)
        if not kept:
            self.victims(line)
        return "miss"

    def victims(self, line):
        """A miss of an absent line took a way: a WriteBack names a dirty victim, else a full set lost a clean line."""
        index = line % self.sets
        if any(other % self.sets == index for other in self.writebacks):
            return
        others = [other for other, view in self.lines.items()
                  if other != line and other % self.sets == index and view.present != NO]
        if len(others) < CLIENT_WAYS:
            return
        for other in others:
            view = self.lines[other]
            if view.present == YES and not view.dirty:
                view.present = MAYBE
