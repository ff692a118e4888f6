"""Link-side drivers, the fabric around the client, and the cycle loop of the client testbench."""

import os
import random
import traceback
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.fabric.home import CLIENT, AgentReq, AgentRsp, DataBeat, FabricError, Home, HomeRsp
from dv.fabric.sched import Event, Scheduler
from dv.model import defs
from dv.model.memory import MemoryModel

import client_cover
from client_dirty import DirtyLedger
from client_model import BEAT_SLOTS, SLOT_BITS, SLOT_MASK, TAGS, LinkBoard, ScoreboardError, WritePacket, make_header

CLOCK_NS = 2.5
WATCHDOG_CYCLES = 3000
I, S, E, O, M = defs.MOESI_I, defs.MOESI_S, defs.MOESI_E, defs.MOESI_O, defs.MOESI_M
PROBE = "probe"
WB_TXN_BASE = 0x80
WB_ENTRIES = 32
AGENT_BUFFER_ENTRIES = 16


class TestbenchError(AssertionError):
    pass


def value_of(signal):
    value = signal.value
    if not value.is_resolvable:
        raise TestbenchError(f"{signal._name} is {value}")
    return int(value)


class UnitHome(Home):
    """The shared home, with a snoop-only requester and a WbAck delay for the unit tests."""

    def __init__(self, *args, wb_ack_delay=0, **kwargs):
        super().__init__(*args, **kwargs)
        self.wb_ack_delay = wb_ack_delay
        self.serve_delay = 0
        self.client_read_delay = 0
        self.dirty_moves_to_client = False
        self.fail_lines = {}
        self.wb_hold_lines = set()
        self.wb_ack_early = False
        self.handed_over = {}

    def probe(self, line, invalidate):
        op = defs.FAB_RD_UNIQUE if invalidate else defs.FAB_RD_SHARED
        return self.request(PROBE, op, line, 0)

    def _until_client_reset(self, generator):
        """Run a transaction with the client, dropping it when the client is reset."""
        count = self.client_reset_count
        while True:
            if self.client_reset_count != count:
                generator.close()
                return None
            try:
                condition = next(generator)
            except StopIteration as stop:
                return stop.value
            yield self._or_reset(condition, count)

    def _or_reset(self, condition, count):
        if isinstance(condition, Event):
            return lambda: condition.fired or self.client_reset_count != count
        if callable(condition):
            return lambda: condition() or self.client_reset_count != count
        return condition

    def _read(self, requester, op, line, mask, txn):
        if requester == CLIENT:
            result = yield from self._until_client_reset(self._serve_read(requester, op, line, mask, txn))
            return result
        result = yield from self._serve_read(requester, op, line, mask, txn)
        return result

    def _serve_read(self, requester, op, line, mask, txn):
        if requester != CLIENT and self.serve_delay:
            yield self.serve_delay
        if requester == CLIENT and self.client_read_delay:
            yield self.client_read_delay
        if requester == CLIENT and line in self.fail_lines:
            result = yield from self._fail_read(line, txn)
            return result
        if requester == CLIENT and op == defs.FAB_RD_UNIQUE and self.dirty_moves_to_client:
            result = yield from self._read_leaving_memory_stale(line, mask, txn)
            return result
        if requester != PROBE:
            result = yield from super()._read(requester, op, line, mask, txn)
            return result
        entry = self.entry(line)
        invalidate = op == defs.FAB_RD_UNIQUE
        owner = entry.holders.get(CLIENT, I) in (M, O, E)
        new_state, dirty = yield from self._snoop_client(line, invalidate)
        if new_state == I:
            entry.holders.pop(CLIENT, None)
        else:
            entry.holders[CLIENT] = new_state
        if owner:
            self._merge(line, dirty, "client snoop")
        elif dirty:
            self._check_stale_snoop(line, dirty)
        return None

    def _check_stale_snoop(self, line, dirty):
        """Snoop data of a line the client no longer owns, which the home drops.

        The probe snoops without asking the directory. A client that gave the
        line up while its WriteBack is still queued answers from the writeback
        buffer, so the data must be the copy it last handed over or newer.
        """
        bound = self.handed_over.get(line)
        if bound is None:
            raise FabricError(f"probe of line {line:#x}: dirty data from a client that never gave the line up")
        observed = {16 * sector + index: value for sector, data in dirty.items() for index, value in enumerate(data)}
        self.model.check(bound, observed, f"stale snoop data of line {line:#x}")
        self.stats["probes_stale"] += 1

    def _check_dirty(self, line, dirty, source):
        super()._check_dirty(line, dirty, source)
        if dirty and source in (CLIENT, "client snoop", "client write-back"):
            self.handed_over[line] = self.model.bound_now(line, include_pending=False)

    def _fail_read(self, line, txn):
        """An error Comp with no fill; the directory keeps the client's state as it was."""
        code = self.fail_lines[line]
        yield self.ddr_latency
        ack = Event()
        self.comp_acks[txn] = ack
        self.rsp_out.append(HomeRsp(defs.FAB_COMP, txn, self.client_state(line), 0, code))
        self.stats["comp_error"] += 1
        yield ack

    def clear_poison(self, line):
        """A CPU store rewrote every byte of the line, so its data is known again."""
        entry = self.entry(line)
        if not entry.poisoned:
            return
        entry.poisoned = False
        order = self.model.order(line)
        order.poisoned = False
        if not order.pending:
            order.uncertain = False
        self.stats["poison_cleared"] += 1

    def _read_leaving_memory_stale(self, line, mask, txn):
        """A client RdUnique after which memory keeps its old copy of the sectors that moved dirty.

        The shared home copies them into memory as they move, so we put the old
        value back once the fill is queued. A client that drops one of them then
        leaves only stale data behind.
        """
        stale = bytes(self.image(line))
        transaction = super()._read(CLIENT, defs.FAB_RD_UNIQUE, line, mask, txn)
        restored = False
        try:
            condition = next(transaction)
            while True:
                if not restored and self.comp_acks.get(txn) is condition:
                    restored = True
                    image = self.image(line)
                    for beat in self.dat_out:
                        if beat.kind != defs.FAB_DAT_FILL or beat.txn != txn or beat.line != line:
                            continue
                        for index in range(4):
                            if (beat.dirty >> index) & 1:
                                sector = 4 * beat.half + index
                                image[16 * sector:16 * sector + 16] = stale[16 * sector:16 * sector + 16]
                                self.stats["sectors_moved_dirty"] += 1
                yield condition
                condition = next(transaction)
        except StopIteration as stop:
            return stop.value

    def _write_back(self, line, mask, txn):
        yield from self._until_client_reset(self._delayed_write_back(line, mask, txn))

    def _delayed_write_back(self, line, mask, txn):
        if self.wb_ack_delay:
            yield self.wb_ack_delay
        if line in self.wb_hold_lines:
            yield lambda: line not in self.wb_hold_lines
        if self.wb_ack_early:
            yield from self._write_back_acked_early(line, mask, txn)
            return
        yield from super()._write_back(line, mask, txn)

    def _write_back_acked_early(self, line, mask, txn):
        """WbAck as soon as the WriteBack arrives, then the data, which is still checked and merged.

        The line stays busy at the home until its data is in, so later
        requests of it wait as they do behind any WriteBack. The agent may
        reuse the txn once WbAck is out, so only this WriteBack's beats are
        taken, in arrival order.
        """
        self.rsp_out.append(HomeRsp(defs.FAB_WB_ACK, txn, I, 0, 0))
        self.stats["wb_ack_early"] += 1
        key = (defs.FAB_DAT_WRITE_BACK, txn)
        halves = [half for half in (0, 1) if (mask >> (4 * half)) & 0xF]
        start = self.sched.cycle
        yield lambda: len(self.data_in[key]) >= len(halves) or self.sched.cycle - start > 4000
        beats = [beat for _, beat in self.data_in[key][:len(halves)]]
        del self.data_in[key][:len(halves)]
        if [beat.half for beat in beats] != halves:
            raise FabricError(f"WriteBack txn {txn} line {line:#x}: data halves {[b.half for b in beats]} "
                              f"for mask {mask:#04x}")
        data = {}
        for beat in beats:
            if beat.line != line:
                raise FabricError(f"WriteBack txn {txn} of line {line:#x}: data names line {beat.line:#x}")
            for index in range(4):
                if (beat.sectors >> index) & 1:
                    data[4 * beat.half + index] = ((beat.data >> (128 * index)) & SLOT_MASK).to_bytes(16, "little")
        if self._sector_mask(data) != mask:
            raise FabricError(f"WriteBack txn {txn} line {line:#x}: sectors {self._sector_mask(data):#04x}, "
                              f"mask {mask:#04x}")
        entry = self.entry(line)
        if entry.holders.get(CLIENT, I) in (M, O, E):
            self._merge(line, data, "client write-back")
            entry.holders.pop(CLIENT, None)
            self.stats["writebacks"] += 1
        else:
            self.stats["writebacks_stale"] += 1


class FabricDriver:
    """The home's side of the credit-based fabric ports.

    Beats into the agent go only with a credit the agent returned. Credits for
    the agent's beats are returned one per cycle from `initial` after reset,
    then one per beat received, each after a random hold; a held channel
    returns none. Every beat from the agent must have a credit.
    """

    IN_FIELDS = {
        "snp": ("op", "txn", "line"),
        "rsp": ("op", "txn", "state", "mask", "err"),
        "dat": ("kind", "txn", "line", "half", "sectors", "dirty", "data"),
    }
    CREDIT_NAMES = ("req", "recall", "rsp", "dat")

    def __init__(self, env, home, rng):
        self.env = env
        self.dut = env.dut
        self.home = home
        self.rng = rng
        self.queues = {"snp": home.snp_out, "rsp": home.rsp_out, "dat": home.dat_out}
        self.initial = {name: defs.FAB_CREDIT_INIT for name in self.CREDIT_NAMES}
        self.hold_rate = 0.0
        self.send_gap_rate = 0.0
        self.held = set()
        self.send_held = set()
        self.reset()
        self.client_reads = {}
        self.read_masks = {}
        self.counts = {}
        self.writebacks = {}
        self.max_reads = 0
        self.max_writebacks = 0
        self.beats = 0
        self.observers = []

    def reset(self):
        self.credits = {name: 0 for name in self.queues}
        self.owed = dict(self.initial)
        self.available = {name: 0 for name in self.CREDIT_NAMES}
        self.credit_seen = {name: 0 for name in self.queues}
        self.deepest = {name: 0 for name in self.queues}

    def idle(self):
        dut = self.dut
        for name, fields in self.IN_FIELDS.items():
            getattr(dut, f"s_fab_{name}_valid").value = 0
            for field_name in fields:
                getattr(dut, f"s_fab_{name}_{field_name}").value = 0
        for signal in (dut.m_fab_req_credit, dut.m_fab_req_recall_credit, dut.m_fab_rsp_credit, dut.m_fab_dat_credit):
            signal.value = 0

    def drive(self):
        dut = self.dut
        for name, queue in self.queues.items():
            valid = getattr(dut, f"s_fab_{name}_valid")
            if (queue and self.credits[name] > 0 and name not in self.send_held
                    and self.rng.random() >= self.send_gap_rate):
                beat = queue.popleft()
                self.credits[name] -= 1
                valid.value = 1
                for field_name in self.IN_FIELDS[name]:
                    getattr(dut, f"s_fab_{name}_{field_name}").value = getattr(beat, field_name)
                self.sent(name, beat)
            else:
                if queue and self.credits[name] == 0:
                    client_cover.event(f"no_credit_{name}_in")
                valid.value = 0
            if self.credit_seen[name] >= AGENT_BUFFER_ENTRIES:
                self.deepest[name] = max(self.deepest[name], AGENT_BUFFER_ENTRIES - self.credits[name])
        for name, signal in (("req", dut.m_fab_req_credit), ("recall", dut.m_fab_req_recall_credit),
                             ("rsp", dut.m_fab_rsp_credit), ("dat", dut.m_fab_dat_credit)):
            if self.owed[name] > 0 and name not in self.held and self.rng.random() >= self.hold_rate:
                self.owed[name] -= 1
                self.available[name] += 1
                signal.value = 1
            else:
                signal.value = 0

    def count(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1
        client_cover.event(name)

    def observe(self, direction, name, beat):
        for observer in self.observers:
            observer(direction, name, beat)

    def sent(self, name, beat):
        env = self.env
        if env.trace:
            env.dut._log.info(f"cycle {env.cycle} home {name} {beat}")
        self.observe("in", name, beat)
        self.beats += 1
        env.progress = True
        if name == "snp":
            invalidate = beat.op == defs.FAB_SNP_INVALID
            kind = "snp_invalid" if invalidate else "snp_shared"
            pending = next((op for line, op in self.client_reads.values() if line == beat.line), None)
            if pending is not None:
                read_kind = "rd_unique" if pending == defs.FAB_RD_UNIQUE else "rd_shared"
                self.count(f"{kind}_vs_{read_kind}_in_flight")
            if beat.line in self.writebacks.values():
                self.count(f"{kind}_vs_writeback_in_flight")
            client_cover.snoop(kind, self.home.client_state(beat.line))
        elif name == "rsp" and beat.op == defs.FAB_COMP:
            client_cover.event("comp_error" if beat.err else "comp")
            if beat.txn in self.client_reads:
                env.dirty.comp(self.client_reads[beat.txn][0])
            if beat.mask & ~self.read_masks.get(beat.txn, 0):
                self.count("fill_with_extra_sectors")
        elif name == "rsp" and beat.op == defs.FAB_WB_ACK:
            self.writebacks.pop(beat.txn, None)
            env.dirty.writeback_acked(beat.txn)
        elif name == "dat" and beat.kind == defs.FAB_DAT_FILL:
            env.dirty.fill(beat)
            if beat.dirty:
                self.count("fill_with_dirty_sectors")

    def sample(self):
        dut = self.dut
        for name in self.queues:
            if value_of(getattr(dut, f"s_fab_{name}_credit")):
                self.credits[name] += 1
                self.credit_seen[name] += 1
        if value_of(dut.m_fab_req_valid):
            recall = value_of(dut.m_fab_req_recall)
            self.take_credit("recall" if recall else "req")
            req = AgentReq(value_of(dut.m_fab_req_op), value_of(dut.m_fab_req_txn), value_of(dut.m_fab_req_line),
                           value_of(dut.m_fab_req_mask), recall)
            if self.env.trace:
                self.env.dut._log.info(f"cycle {self.env.cycle} agent req {req}")
            self.track_request(req)
            self.observe("out", "req", req)
            self.home.on_req(req)
        if value_of(dut.m_fab_rsp_valid):
            self.take_credit("rsp")
            rsp = AgentRsp(value_of(dut.m_fab_rsp_op), value_of(dut.m_fab_rsp_txn), value_of(dut.m_fab_rsp_line),
                           value_of(dut.m_fab_rsp_state), value_of(dut.m_fab_rsp_data), value_of(dut.m_fab_rsp_err))
            if self.env.trace:
                self.env.dut._log.info(f"cycle {self.env.cycle} agent rsp {rsp}")
            if rsp.op == defs.FAB_COMP_ACK:
                self.client_reads.pop(rsp.txn, None)
            if rsp.err:
                raise TestbenchError(f"agent response op {rsp.op} txn {rsp.txn} with err {rsp.err}")
            if rsp.op == defs.FAB_SNP_RESP:
                self.env.dirty.snoop_response(rsp.line, rsp.state, self.env.board)
            self.observe("out", "rsp", rsp)
            self.home.on_rsp(rsp)
        if value_of(dut.m_fab_dat_valid):
            self.take_credit("dat")
            beat = DataBeat(value_of(dut.m_fab_dat_kind), value_of(dut.m_fab_dat_txn), value_of(dut.m_fab_dat_line),
                            value_of(dut.m_fab_dat_half), value_of(dut.m_fab_dat_sectors),
                            value_of(dut.m_fab_dat_dirty), value_of(dut.m_fab_dat_data))
            if beat.kind not in (defs.FAB_DAT_WRITE_BACK, defs.FAB_DAT_SNP):
                raise TestbenchError(f"client data beat of kind {beat.kind}")
            if beat.kind == defs.FAB_DAT_SNP:
                self.env.dirty.snoop_data(beat)
            self.observe("out", "dat", beat)
            self.home.on_dat(beat)

    def track_request(self, req):
        env = self.env
        env.progress = True
        if req.op in (defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE):
            if req.txn >= WB_TXN_BASE:
                raise TestbenchError(f"read request with txn {req.txn:#x} outside the MSHR range")
            if req.txn in self.client_reads:
                raise TestbenchError(f"read request reuses txn {req.txn:#x} before its CompAck")
            # A second request of a line may leave before the first one's CompAck;
            # the home serializes it behind that transaction.
            if any(line == req.line for line, _ in self.client_reads.values()):
                self.count("request_before_comp_ack")
            self.client_reads[req.txn] = (req.line, req.op)
            self.read_masks[req.txn] = req.mask
            self.max_reads = max(self.max_reads, len(self.client_reads))
            if len(self.client_reads) >= 128:
                self.count("mshrs_full")
            name = "rd_shared" if req.op == defs.FAB_RD_SHARED else (
                "rd_unique_upgrade" if req.mask == 0 else "rd_unique")
            client_cover.request(name)
        elif req.op == defs.FAB_WRITE_BACK:
            if not WB_TXN_BASE <= req.txn < WB_TXN_BASE + WB_ENTRIES:
                raise TestbenchError(f"WriteBack with txn {req.txn:#x} outside the writeback range")
            if req.txn in self.writebacks:
                raise TestbenchError(f"WriteBack reuses txn {req.txn:#x} before its WbAck")
            if req.mask == 0:
                raise TestbenchError(f"WriteBack of line {req.line:#x} with no dirty sector")
            env.dirty.writeback(req.txn, req.line, req.mask, env.board)
            self.writebacks[req.txn] = req.line
            self.max_writebacks = max(self.max_writebacks, len(self.writebacks))
            if len(self.writebacks) >= WB_ENTRIES:
                self.count("writeback_buffer_full")
            client_cover.request("write_back")
        else:
            client_cover.request(f"op{req.op}")

    def take_credit(self, name):
        self.env.progress = True
        if self.available[name] <= 0:
            raise TestbenchError(f"agent sent a {name} beat with no credit")
        self.available[name] -= 1
        self.owed[name] += 1
        if self.available[name] == 0:
            client_cover.event(f"credits_used_up_{name}")


class ClientDataOut:
    """The client's own data output towards the fabric port (``m_cdat``), watched at the client's ports.

    A beat offered and not taken must stay as it was until it is taken. Waits
    are counted per data kind, so tests can show that a beat of each kind was
    held back. The client's response input (``s_crsp``) is watched the same way.
    """

    FIELDS = ("kind", "txn", "line", "half", "sectors", "dirty", "data")

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.reset()
        self.waits = {}
        self.longest = {}
        self.response_waits = 0

    def reset(self):
        self.held = None
        self.held_cycles = 0

    def sample(self):
        dut = self.dut
        valid = value_of(dut.cdat_out_valid)
        ready = value_of(dut.cdat_out_ready)
        if value_of(dut.crsp_in_valid) and not value_of(dut.crsp_in_ready):
            self.response_waits += 1
        if not valid:
            if self.held is not None:
                raise TestbenchError(f"m_cdat beat {self.held} withdrawn before it was taken")
            return
        beat = tuple(value_of(getattr(dut, f"cdat_out_{name}")) for name in self.FIELDS)
        if self.held is not None and beat != self.held:
            raise TestbenchError(f"m_cdat beat changed while waiting: {self.held} became {beat}")
        if ready:
            self.reset()
            return
        self.held = beat
        self.held_cycles += 1
        kind = {defs.FAB_DAT_SNP: "snoop", defs.FAB_DAT_WRITE_BACK: "write_back"}.get(beat[0], f"kind{beat[0]}")
        self.waits[kind] = self.waits.get(kind, 0) + 1
        self.longest[kind] = max(self.longest.get(kind, 0), self.held_cycles)
        client_cover.event(f"{kind}_data_waits")


class LinkSide:
    """The device side of the client: ReadSectors and WriteSectors in, answers out."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.dut = dut
        self.req_queue = deque()
        self.wrt_queue = deque()
        self.req_offer = None
        self.wrt_offer = None
        self.wrt_beat = 0
        self.req_gap = 0.0
        self.wrt_gap = 0.0
        self.dat_ready_rate = 1.0
        self.rsp_ready_rate = 1.0
        self.dat_hold = False
        self.dat_ready = 0
        self.rsp_ready = 0
        self.dat_packet = None
        self.dat_first = None
        self.req_taken = 0
        self.first_dat_valid = {}
        # hold the beats after a write's first one, and drop cut packets at link down
        self.wrt_hold_rest = False
        self.cut_at_link_down = False

    def idle(self):
        dut = self.dut
        dut.s_req_valid.value = 0
        dut.s_req_header.value = 0
        dut.s_wrt_valid.value = 0
        dut.s_wrt_header.value = 0
        dut.s_wrt_data.value = 0
        dut.s_wrt_count.value = 0
        dut.s_wrt_last.value = 0
        dut.m_dat_ready.value = 0
        dut.m_rsp_ready.value = 0
        self.req_offer = None
        self.wrt_offer = None
        self.wrt_beat = 0
        self.dat_packet = None

    def drive(self, rng):
        dut = self.dut
        if not self.env.link_is_up:
            # a down link delivers nothing; an offer already made waits for the link
            dut.s_req_valid.value = 0
            dut.s_wrt_valid.value = 0
            self.wrt_driving = False
            dut.m_dat_ready.value = 1
            dut.m_rsp_ready.value = 1
            self.dat_ready = 1
            self.rsp_ready = 1
            return
        if self.req_offer is None and self.req_queue and not (self.req_gap and rng.random() < self.req_gap):
            self.req_offer = self.req_queue.popleft()
            tag, line, mask, _ = self.req_offer
            dut.s_req_header.value = make_header(defs.OP_READ_SECTORS, tag, line, mask)
        dut.s_req_valid.value = int(self.req_offer is not None)

        if self.wrt_offer is None and self.wrt_queue and not (self.wrt_gap and rng.random() < self.wrt_gap):
            self.wrt_offer = self.wrt_queue.popleft()
            self.wrt_beat = 0
            self.wrt_beats = self.wrt_offer.beats()
            dut.s_wrt_header.value = self.wrt_offer.header()
        held = self.wrt_beat and (self.wrt_hold_rest or (self.wrt_gap and rng.random() < self.wrt_gap / 2))
        if self.wrt_offer is not None and not held:
            count, data, last = self.wrt_beats[self.wrt_beat]
            dut.s_wrt_data.value = data
            dut.s_wrt_count.value = count
            dut.s_wrt_last.value = int(last)
            dut.s_wrt_valid.value = 1
            self.wrt_driving = True
        else:
            dut.s_wrt_valid.value = 0
            self.wrt_driving = False

        if self.env.first_up_cycle == self.env.cycle:
            self.env.first_offers = [offer for offer in (self.req_offer, self.wrt_offer) if offer is not None]

        self.dat_ready = int(not self.dat_hold and (self.dat_ready_rate >= 1.0 or rng.random() < self.dat_ready_rate))
        self.rsp_ready = int(self.rsp_ready_rate >= 1.0 or rng.random() < self.rsp_ready_rate)
        dut.m_dat_ready.value = self.dat_ready
        dut.m_rsp_ready.value = self.rsp_ready

    def cut(self, board):
        """Link down as the link port does it: the packets on offer are dropped, a write part taken as well."""
        self.req_offer = None
        if self.wrt_offer is not None and self.wrt_beat:
            board.write_cut(self.wrt_offer.tag)
        self.wrt_offer = None
        self.wrt_beat = 0

    def sample(self, cycle, board, check_valid):
        dut = self.dut
        env = self.env
        if self.req_offer is not None and value_of(dut.s_req_ready):
            tag, line, mask, hit_candidate = self.req_offer
            board.read_sent(cycle, tag, line, mask, hit_candidate)
            client_cover.read(mask)
            env.note_taken(self.req_offer)
            self.req_offer = None
            self.req_taken += 1
            env.progress = True
        if self.wrt_offer is not None and self.wrt_driving and value_of(dut.s_wrt_ready):
            env.progress = True
            if self.wrt_beat == 0:
                # the write is placed in the line's order once its first beat is taken
                board.write_sent(cycle, self.wrt_offer)
                env.dirty.write_taken(self.wrt_offer.tag, self.wrt_offer.line, self.wrt_offer.mask)
                client_cover.write(self.wrt_offer)
                env.note_taken(self.wrt_offer)
            self.wrt_beat += 1
            if self.wrt_beat == len(self.wrt_beats):
                self.wrt_offer = None

        dat_valid = value_of(dut.m_dat_valid)
        rsp_valid = value_of(dut.m_rsp_valid)
        if check_valid and (dat_valid or rsp_valid):
            raise TestbenchError("m_dat_valid or m_rsp_valid high in reset")
        if dat_valid:
            if self.dat_first is None:
                self.dat_first = cycle
            if not self.dat_ready:
                client_cover.event("dat_backpressure")
            else:
                self.take_dat_beat(cycle, board)
        if rsp_valid:
            if not self.rsp_ready:
                client_cover.event("rsp_backpressure")
            else:
                env.progress = True
                kind = board.response(cycle, value_of(dut.m_rsp_header))
                client_cover.event(kind)

    def take_dat_beat(self, cycle, board):
        dut = self.dut
        header = value_of(dut.m_dat_header)
        count = value_of(dut.m_dat_count)
        last = value_of(dut.m_dat_last)
        data = value_of(dut.m_dat_data)
        if self.dat_packet is None:
            self.dat_packet = (header, [])
        elif header != self.dat_packet[0]:
            raise TestbenchError("m_dat header changed inside a packet")
        if not 1 <= count <= BEAT_SLOTS:
            raise TestbenchError(f"m_dat beat count {count}")
        slots = self.dat_packet[1]
        for index in range(count):
            slots.append((data >> (SLOT_BITS * index)) & SLOT_MASK)
        expected = bin((header >> 8) & 0xFF).count("1")
        if len(slots) > expected or (len(slots) == expected) != bool(last) or (not last and count != BEAT_SLOTS):
            raise TestbenchError(f"m_dat beat of {count} slots, last {last}, {len(slots)} of {expected} slots")
        self.env.progress = True
        if last:
            first = self.dat_first
            self.dat_packet = None
            self.dat_first = None
            record = board.read_data(cycle, header, slots, first)
            for observer in self.env.answer_observers:
                observer(cycle, record, slots)


class ClientEnv:
    def __init__(self, dut, seed, ddr_latency=20, wb_ack_delay=0, cpu_count=2, extra_sector_rate=0.25):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.memory = MemoryModel(seed)
        self.sched = Scheduler()
        self.home = UnitHome(self.sched, self.memory, seed, ddr_latency=ddr_latency, cpu_count=cpu_count,
                             extra_sector_rate=extra_sector_rate, wb_ack_delay=wb_ack_delay)
        self.fabric = FabricDriver(self, self.home, random.Random(seed + 3))
        self.link = LinkSide(self)
        self.data_out = ClientDataOut(self)
        self.board = LinkBoard(self.memory)
        self.dirty = DirtyLedger()
        self.free_tags = deque(range(TAGS))
        self.cycle = 0
        self.failure = None
        self.progress = False
        self.idle_cycles = 0
        self.watchdog = WATCHDOG_CYCLES
        self.reset_cycles = 0
        self.rst_value = 0
        self.rst_seen_low = False
        self.link_up_delay = 0
        self.link_down_pulse = False
        self.link_drop_request = 0
        self.link_is_up = False
        self.first_cycle_taken = 0
        self.first_up_cycle = None
        self.rising_after_reset = False
        self.first_offers = []
        self.hooks = []
        self.answer_observers = []
        self.stale_seen = 0
        self.trace = bool(os.environ.get("RK_TRACE"))

    # Set-up

    async def start(self, reset_cycles=5):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.link_up.value = 0
        dut.link_down.value = 0
        self.link.idle()
        self.fabric.idle()
        self.reset_cycles = reset_cycles
        cocotb.start_soon(self._loop())
        await self.wait_for(lambda: self.rst_value == 1 and int(self.dut.link_up.value), 200, "reset release")

    def reset(self, cycles):
        """Reset the client and fabric port: their lines are lost and the home poisons what they owned."""
        self.reset_cycles = cycles

    # Traffic

    def take_tag(self):
        if not self.free_tags:
            return None
        return self.free_tags.popleft()

    def free_tag_later(self, tag):
        self.free_tags.append(tag)

    def read(self, line, mask, tag=None, hit_candidate=False):
        """Queue a ReadSectors; returns its tag."""
        if tag is None:
            tag = self._fresh_tag()
        self.link.req_queue.append((tag, line, mask, hit_candidate))
        return tag

    def write(self, line, written, tag=None):
        if tag is None:
            tag = self._fresh_tag()
        packet = WritePacket(tag, line, dict(written))
        self.link.wrt_queue.append(packet)
        return packet

    def _fresh_tag(self):
        for _ in range(len(self.free_tags)):
            tag = self.free_tags.popleft()
            self.free_tags.append(tag)
            if not self.board.tag_busy(tag) and not self._tag_queued(tag):
                return tag
        raise TestbenchError("testbench: no free tag")

    def _tag_queued(self, tag):
        return any(item[0] == tag for item in self.link.req_queue) or any(
            packet.tag == tag for packet in self.link.wrt_queue) or (
            self.link.req_offer is not None and self.link.req_offer[0] == tag) or (
            self.link.wrt_offer is not None and self.link.wrt_offer.tag == tag)

    def link_outstanding(self):
        link = self.link
        return (len(link.req_queue) + len(link.wrt_queue) + int(link.req_offer is not None)
                + int(link.wrt_offer is not None) + self.board.outstanding())

    def random_write(self, line, partial_rate=0.5):
        """Random byte-masked write of one line: whole sectors, or scattered bytes."""
        rng = self.rng
        mask = rng.randint(1, 255)
        written = {}
        for sector in defs.mask_sectors(mask):
            if rng.random() < partial_rate:
                count = rng.randint(1, 15)
                offsets = rng.sample(range(16), count)
            else:
                offsets = range(16)
            for index in offsets:
                written[16 * sector + index] = rng.getrandbits(8)
        return written

    def note_taken(self, offer):
        # The link side can offer nothing before link_up, so the first cycle after a
        # reset in which a request can be offered is the one where link_up rises.
        if any(offer is first for first in self.first_offers):
            self.first_cycle_taken += 1
            client_cover.event("access_first_cycle_after_reset")

    # CPU traffic

    def cpu_access(self, cpu, line, written=None):
        """Generator: one CPU load or store of `line`, taking the line from the home first."""
        home = self.home
        store = written is not None
        state = cpu.state(line)
        if store and state not in (M, E):
            yield home.request(cpu.name, defs.FAB_RD_UNIQUE, line, defs.FULL_MASK)
        elif not store and state == I:
            yield home.request(cpu.name, defs.FAB_RD_SHARED, line, defs.FULL_MASK)
        entry = cpu.lines.get(line)
        if entry is None or (store and entry[0] not in (M, E)):
            return False
        if store:
            if self.memory.order(line).pending:
                # a store beside a pending GPU write could not be placed in the line's order
                return False
            for position, value in written.items():
                entry[1][position] = value
                entry[2].add(position // 16)
            entry[0] = M
            self.memory.store(line, written)
            if len(written) == defs.LINE_BYTES:
                home.clear_poison(line)
            cpu.stores += 1
        else:
            observed = {i: entry[1][i] for i in range(defs.LINE_BYTES)}
            self.memory.check(self.memory.bound_now(line, include_pending=False), observed,
                              f"{cpu.name} load of line {line:#x}")
            cpu.loads += 1
        return True

    def cpu_agent(self, cpu, lines, operations, store_rate=0.4, think=(5, 40), evict_rate=0.1):
        rng = random.Random(self.seed * 7 + self.home.cpus.index(cpu))
        for _ in range(operations):
            yield rng.randint(*think)
            line = rng.choice(lines)
            if rng.random() < evict_rate and line in cpu.lines and not self.home.entry(line).busy:
                self.home.cpu_evict(cpu, line)
                continue
            if rng.random() < store_rate:
                offset = rng.randrange(defs.LINE_BYTES)
                length = rng.randint(1, min(16, defs.LINE_BYTES - offset))
                written = {offset + i: rng.getrandbits(8) for i in range(length)}
                yield from self.cpu_access(cpu, line, written)
            else:
                yield from self.cpu_access(cpu, line)

    def spawn(self, generator):
        done = Event()

        def wrapper():
            result = yield from generator
            done.set(result)
        self.sched.spawn(wrapper())
        return done

    # Waiting

    def check(self):
        if self.failure:
            raise TestbenchError(self.failure)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self.check()

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
            self.check()
        raise TestbenchError(f"cycle {self.cycle}: {what} not reached in {limit} cycles")

    async def wait_event(self, event, limit, what):
        await self.wait_for(lambda: event.fired, limit, what)
        return event.value

    def quiet(self):
        return self.link_outstanding() == 0 and self.sched.idle() and not any(self.fabric.queues.values())

    async def drain(self, limit=20000):
        await self.wait_for(self.quiet, limit, "every request answered and the fabric idle")

    # The cycle loop

    async def _loop(self):
        dut = self.dut
        try:
            while True:
                await RisingEdge(dut.clk)
                self.cycle += 1
                self._drive()
                await ReadOnly()
                self._sample()
        except AssertionError as error:
            self.failure = f"cycle {self.cycle}: {error}"
        except Exception as error:  # noqa: BLE001
            self.failure = f"cycle {self.cycle}: testbench fault {error!r}"
            self.dut._log.error(traceback.format_exc())

    def _drive(self):
        dut = self.dut
        value = 0 if self.reset_cycles else 1
        if value != self.rst_value:
            dut.rst_n.value = value
            if value == 0:
                self._enter_reset()
            else:
                # the link port pulses link_down as its reset ends, and is up a little later
                dut.link_down.value = 1
                self.link_down_pulse = True
                self.link_up_delay = 3
                self.rising_after_reset = True
            self.rst_value = value
        elif self.link_down_pulse:
            dut.link_down.value = 0
            self.link_down_pulse = False
        elif self.link_drop_request and value:
            dut.link_up.value = 0
            dut.link_down.value = 1
            self.link_is_up = False
            self.link_down_pulse = True
            self.link_up_delay = self.link_drop_request
            self.link_drop_request = 0
            if self.link.cut_at_link_down:
                self.link.cut(self.board)
            self.board.orphan_all()
            client_cover.event("link_down_in_traffic")
        if self.link_up_delay:
            self.link_up_delay -= 1
            if not self.link_up_delay:
                dut.link_up.value = 1
                self.link_is_up = True
                if self.rising_after_reset:
                    self.first_up_cycle = self.cycle
                    self.rising_after_reset = False
        if value == 0:
            self.link.idle()
            self.fabric.idle()
            return
        self.link.drive(self.rng)
        self.fabric.drive()

    def link_drop(self, cycles):
        """The peer was reset: link_up falls with a link_down pulse, and rises `cycles` later."""
        self.link_drop_request = cycles

    def _enter_reset(self):
        dut = self.dut
        dut.link_up.value = 0
        self.link_is_up = False
        if self.cycle > 2:
            self.home.client_reset()
            client_cover.event("reset_in_traffic" if self.board.outstanding() else "reset_idle")
        self.board.forget_all()
        self.data_out.reset()
        self.dirty.reset()
        self.fabric.reset()
        self.fabric.client_reads.clear()
        self.fabric.writebacks.clear()
        self.link.req_queue.clear()
        self.link.wrt_queue.clear()

    def _sample(self):
        dut = self.dut
        in_reset = self.rst_value == 0
        settled = in_reset and self.rst_seen_low
        self.rst_seen_low = in_reset
        self.progress = False
        if in_reset:
            if settled:
                self._check_reset_outputs()
            self.reset_cycles -= 1
            self.sched.step()
            return
        self.link.sample(self.cycle, self.board, False)
        self.fabric.sample()
        self.data_out.sample()
        for hook in self.hooks:
            hook(self)
        self.sched.step()
        stale = self.home.stats["writebacks_stale"]
        if stale > self.stale_seen:
            self.stale_seen = stale
            client_cover.event("stale_writeback")
        if self.progress or self.quiet() or (not self.link_outstanding() and self.sched.idle()):
            self.idle_cycles = 0
        else:
            self.idle_cycles += 1
            if self.idle_cycles > self.watchdog:
                raise TestbenchError(f"watchdog: no progress for {self.watchdog} cycles with "
                                     f"{self.link_outstanding()} link requests outstanding")

    def _check_reset_outputs(self):
        dut = self.dut
        for name in ("s_req_ready", "s_wrt_ready", "m_dat_valid", "m_rsp_valid", "m_fab_req_valid",
                     "m_fab_rsp_valid", "m_fab_dat_valid", "s_fab_snp_credit", "s_fab_rsp_credit",
                     "s_fab_dat_credit"):
            if value_of(getattr(dut, name)):
                raise TestbenchError(f"{name} high in reset")

    def summary(self):
        home = self.home
        return (f"reads {self.board.answered_reads} writes {self.board.answered_writes} "
                f"read errors {self.board.read_errors}; fabric beats {self.fabric.beats}, "
                f"max reads at home {self.fabric.max_reads}, max writebacks {self.fabric.max_writebacks}, "
                f"dirty sends checked {self.dirty.checked}, home beats unanswered by credits at most "
                f"{self.fabric.deepest}, cycles s_crsp waited {self.data_out.response_waits}; "
                f"home {dict(home.stats)}; cpu loads {sum(c.loads for c in home.cpus)} "
                f"stores {sum(c.stores for c in home.cpus)}")


def lines_spread(base, count, stride=1):
    return [base + stride * index for index in range(count)]


__all__ = ["ClientEnv", "TestbenchError", "lines_spread", "ScoreboardError"]
