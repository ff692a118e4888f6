"""Host, GDDR and GPU L1 models around the device agent's host-request handler."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import handler_cover
from model import defs
from model.flit import Flit, Header
from model.link_channels import Packet, Sink, Source

CLOCK_NS = 2.5
WATCHDOG_CYCLES = 4000
PROXY_TAGS = 128
CHANNELS = ("req", "snp", "rsp", "wrt", "dat")
ANSWERS = (defs.OP_MEM_READ_DATA, defs.OP_MEM_CLAIM_DONE, defs.OP_MEM_WRITE_DONE, defs.OP_MEM_ERROR)
AXI_ERR = {defs.RESP_SLVERR: defs.ERR_SLVERR, defs.RESP_DECERR: defs.ERR_DECERR}


class TestbenchError(AssertionError):
    pass


def line_image(line, version=0):
    return bytes(((line * 5 + version * 29 + index * 3) & 0xFF) for index in range(128))


def sector_int(image, sector):
    return int.from_bytes(image[16 * sector:16 * sector + 16], "little")





@dataclass
class HostRequest:
    kind: str
    line: int
    mask: int = defs.FULL_MASK
    data: bytes = b""
    byte_enables: int = -1
    tag: int = -1
    sent: int = -1
    answered: int = -1
    opcode: int = -1
    err: int = -1
    answer_data: bytes = b""
    gddr: object = None
    invalidated: int = -1
    orphan: bool = False


@dataclass
class Access:
    kind: str
    ident: int
    line: int
    accepted: int
    request: object = None
    image: bytes = b""
    beats: list = field(default_factory=list)
    due: int = 0
    resp: int = 0
    done: int = -1
    strobes: int = 0
    length: int = 2


class Gddr:
    """GPU memory on m_axi: any order across IDs, random latency, errors by line."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.image = {}
        self.latency = (4, 60)
        self.ready_rate = 0.8
        self.error_lines = {}
        self.ar_hold = False
        self.ring_image = {}
        self.reset()

    def reset(self):
        self.held = {}
        self.ar_log = []
        self.fetches = []
        self.reads = []
        self.writes = deque()
        self.pending_w = deque()
        self.w_beats = []
        self.responses = []
        self.r_current = None
        self.b_current = None
        self.accesses = []

    def read(self, line):
        return self.image.get(line) or line_image(line)

    def drive(self, dut):
        rng = self.rng
        dut.m_axi_arready.value = int(not self.ar_hold and rng.random() < self.ready_rate)
        dut.m_axi_awready.value = int(rng.random() < self.ready_rate)
        dut.m_axi_wready.value = int(rng.random() < self.ready_rate)
        cycle = self.env.cycle
        if self.r_current is None:
            due = [access for access in self.reads if access.due <= cycle and not self._older_read_open(access)]
            if due:
                self.r_current = [rng.choice(due), 0]
        if self.r_current is not None:
            access, beat = self.r_current
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = access.ident
            dut.m_axi_rdata.value = int.from_bytes(access.image[64 * beat:64 * beat + 64], "little")
            dut.m_axi_rresp.value = access.resp
            dut.m_axi_rlast.value = int(beat == access.length - 1)
        else:
            dut.m_axi_rvalid.value = 0
        if self.b_current is None:
            due = [access for access in self.writes if access.due <= cycle and access.beats is None]
            if due:
                self.b_current = rng.choice(due)
        if self.b_current is not None:
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bid.value = self.b_current.ident
            dut.m_axi_bresp.value = self.b_current.resp
        else:
            dut.m_axi_bvalid.value = 0

    def _match_w(self):
        env = self.env
        while self.pending_w and self.w_beats:
            access = self.pending_w[0]
            data, strobes, last = self.w_beats.pop(0)
            access.beats.append((data, strobes))
            if last != (len(access.beats) == 2):
                raise TestbenchError(f"WLAST {last} on beat {len(access.beats)} of a two-beat write")
            if not last:
                continue
            self.pending_w.popleft()
            image = bytearray(self.read(access.line))
            for beat, (data, strobes) in enumerate(access.beats):
                for byte in range(64):
                    if (strobes >> byte) & 1:
                        image[64 * beat + byte] = (data >> (8 * byte)) & 0xFF
                access.strobes |= strobes << (64 * beat)
            if not access.resp:
                self.image[access.line] = bytes(image)
            env.check_write_data(access)
            access.beats = None

    def _older_read_open(self, access):
        return any(other.ident == access.ident and other.accepted < access.accepted for other in self.reads)

    def _check_held(self, dut, channel):
        """An address offered without ready must stay offered, unchanged, until it is taken."""
        prefix = f"m_axi_{channel}"
        valid = int(getattr(dut, prefix + "valid").value)
        offer = tuple(int(getattr(dut, prefix + name).value) for name in ("id", "addr", "len", "size", "burst"))
        previous = self.held.pop(channel, None)
        if previous is not None and (not valid or offer != previous):
            raise TestbenchError(f"{channel.upper()} offered without {channel.upper()}READY was dropped or changed "
                                 f"before it was taken: {previous} then valid {valid} {offer}")
        if valid and not int(getattr(dut, prefix + "ready").value):
            self.held[channel] = offer

    def sample(self, dut, cycle):
        env = self.env
        progress = False
        self._check_held(dut, "ar")
        self._check_held(dut, "aw")
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            self._address(dut, "ar", cycle)
            progress = True
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            self._address(dut, "aw", cycle)
            progress = True
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            # AXI lets write data come ahead of its address, so beats wait here for their AW
            if not self.pending_w:
                handler_cover.event("write_data_ahead")
            self.w_beats.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value), int(dut.m_axi_wlast.value)))
            progress = True
        self._match_w()
        if self.r_current is not None and int(dut.m_axi_rready.value):
            access, beat = self.r_current
            if beat == access.length - 1:
                self.reads.remove(access)
                access.done = cycle
                if any(other.accepted < access.accepted for other in self.reads):
                    handler_cover.event("out_of_order_response")
                self.r_current = None
            else:
                self.r_current[1] = 1
            progress = True
        if self.b_current is not None and int(dut.m_axi_bready.value):
            self.writes.remove(self.b_current)
            self.b_current.done = cycle
            self.b_current = None
            progress = True
        return progress

    def _address(self, dut, channel, cycle):
        prefix = f"m_axi_{channel}"
        ident = int(getattr(dut, prefix + "id").value)
        addr = int(getattr(dut, prefix + "addr").value)
        length = int(getattr(dut, prefix + "len").value)
        size = int(getattr(dut, prefix + "size").value)
        burst = int(getattr(dut, prefix + "burst").value)
        if channel == "ar":
            self.ar_log.append((cycle, ident))
        if ident >= defs.MEM_ID_MAINT:
            self._fetch(channel, ident, addr, length, size, burst, cycle)
            return
        if addr % 128 or length != 1 or size != 6 or burst != defs.BURST_INCR:
            raise TestbenchError(f"{channel.upper()} of the handler is not a full-line INCR burst of two 64-byte "
                                 f"beats: addr {addr:#x} len {length} size {size} burst {burst}")
        line = addr >> 7
        kind = "rd" if channel == "ar" else "wr"
        access = Access(kind, ident, line, cycle)
        access.due = cycle + self.rng.randint(*self.latency)
        access.resp = self.error_lines.get(line, defs.RESP_OKAY)
        self.env.check_access(access)
        if kind == "rd":
            access.image = self.read(line)
            self.reads.append(access)
        else:
            self.writes.append(access)
            self.pending_w.append(access)
        self.accesses.append(access)

    def _fetch(self, channel, ident, addr, length, size, burst, cycle):
        """A command fetch of the maintenance engine: one 64-byte beat of the ring."""
        if not self.ring_image:
            raise TestbenchError(f"{channel.upper()} with ID {ident:#x} of the maintenance engine, which is idle")
        if channel != "ar" or length != 0 or size != 6 or burst != defs.BURST_INCR or addr % 64:
            raise TestbenchError(f"{channel.upper()} of the maintenance engine is not a single 64-byte read: "
                                 f"addr {addr:#x} len {length} size {size} burst {burst}")
        if addr not in self.ring_image:
            raise TestbenchError(f"command fetch at {addr:#x}, outside the ring")
        access = Access("fetch", ident, addr >> defs.LINE_SHIFT, cycle, length=1)
        access.image = self.ring_image[addr]
        access.due = cycle + self.rng.randint(*self.latency)
        self.reads.append(access)
        self.fetches.append(access)
        handler_cover.event("command_fetch")


class L1:
    """The GPU L1s: take invalidations and acknowledge each, in order, after a random delay."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.delay = (1, 30)
        self.ready_rate = 0.8
        self.pages_expected = deque()
        self.page_acks = []
        self.reset()

    def reset(self):
        self.queue = deque()
        self.last_ack = 0
        self.offered = {}

    def drive(self, dut):
        dut.m_inval_ready.value = int(self.rng.random() < self.ready_rate)
        ack = 0
        if self.queue and self.queue[0][0] <= self.env.cycle and self.env.cycle > self.last_ack:
            due, line, size = self.queue.popleft()
            ack = 1
            self.last_ack = self.env.cycle
            if size:
                self.page_acks.append((line, self.env.cycle))
            else:
                self.env.inval_acked(line, self.env.cycle)
        dut.s_inval_ack.value = ack

    def sample(self, dut, cycle):
        if not int(dut.m_inval_valid.value):
            return False
        line = int(dut.m_inval_line.value)
        self.offered.setdefault(line, cycle)
        if not int(dut.m_inval_ready.value):
            return False
        size = int(dut.m_inval_size.value)
        start = max(cycle + 1, self.queue[-1][0] + 1 if self.queue else 0)
        self.queue.append((start + self.rng.randint(*self.delay), line, size))
        if size:
            self._page_taken(line, size)
            self.offered.pop(line, None)
            return True
        self.env.inval_taken(line, self.offered.pop(line, cycle))
        return True

    def _page_taken(self, line, size):
        """Page flushes run in ring order, so their invalidations must come in the order they were posted."""
        if not self.pages_expected:
            raise TestbenchError(f"m_inval of line {line:#x} with size {size} and no page flush posted; the handler "
                                 f"invalidates single lines")
        expected = self.pages_expected.popleft()
        if (line, size) != expected:
            raise TestbenchError(f"m_inval of line {line:#x} size {size}, expected the page flush of line "
                                 f"{expected[0]:#x} size {expected[1]}")
        handler_cover.event("page_invalidation")


class HandlerEnv:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(random.getrandbits(32))
        self.cycle = 0
        self.failure = None
        self.progress = False
        self.idle_cycles = 0
        self.watchdog = WATCHDOG_CYCLES
        self.sources = {name: Source(dut, "host", name) for name in CHANNELS}
        self.sinks = {name: Sink(dut, "host", name, self.rng, 1.0) for name in CHANNELS}
        self.gddr = Gddr(self)
        self.l1 = L1(self)
        self.host_reset_cycles = 0
        self.host_in_reset = False
        self.link_up = False
        self.free_tags = list(range(PROXY_TAGS))
        self.outstanding = {}
        self.by_line = {}
        self.backlog = deque()
        self.requests = []
        self.recalls = {}
        self.recall_log = []
        self.ack_delay = (10, 80)
        self.hold_acks = False
        self.acks = []
        self.flits = 0
        self.presence_from = {}
        self.inval_acks = {}
        self.recall_window = {}
        self.lookup_offer = None
        self.lookup_ident = 0
        self.lookups_open = deque()
        self.lookup_lines = []
        self.lookup_rate = 0.0
        self.lookups_checked = 0
        self.flush_sent = False

    async def start(self, phy_delay=4):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.phy_delay.value = phy_delay
        for name in ("dev_rst_n", "host_rst_n", "phy_rst_n", "s_apb_psel", "s_apb_penable", "s_apb_pwrite",
                     "s_apb_paddr", "s_apb_pwdata", "s_lookup_valid", "s_lookup_line", "s_lookup_id",
                     "m_inval_ready", "s_inval_ack", "m_axi_arready", "m_axi_awready", "m_axi_wready",
                     "m_axi_rvalid", "m_axi_bvalid", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast",
                     "m_axi_bid", "m_axi_bresp"):
            getattr(dut, name).value = 0
        for sink in self.sinks.values():
            sink.ready.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.phy_rst_n.value = 1
        dut.dev_rst_n.value = 1
        dut.host_rst_n.value = 1
        cocotb.start_soon(self._loop())
        await self.wait_for(lambda: self.link_up, 3000, "link up")
        await self.wait_for(lambda: self.flush_sent and not self.sources["rsp"].queue, 200, "DeviceFlushDone sent")
        await self.cycles(40)

    # Host requests

    def read(self, line):
        return self._request(HostRequest("rd", line))

    def claim(self, line):
        return self._request(HostRequest("claim", line))

    def write(self, line, mask=defs.FULL_MASK, byte_enables=-1):
        request = HostRequest("wr", line, mask, line_image(line, self.rng.randrange(1, 250)), byte_enables)
        return self._request(request)

    def _request(self, request):
        self.backlog.append(request)
        self.requests.append(request)
        return request

    def _issue(self):
        while self.backlog and self.free_tags and self.link_up:
            request = self.backlog.popleft()
            request.tag = self.free_tags.pop(0)
            self.outstanding[request.tag] = request
            self.by_line.setdefault(request.line, []).append(request)
            if request.kind == "wr":
                slots = []
                partial = request.byte_enables >= 0
                if partial:
                    slots.append(request.byte_enables)
                slots += [sector_int(request.data, sector) for sector in defs.mask_sectors(request.mask)]
                header = Header(defs.OP_MEM_WRITE, mask=request.mask, tag=request.tag, line=request.line,
                                partial=partial).encode()
                self.sources["wrt"].queue.append(Packet(header, slots, request))
            else:
                opcode = defs.OP_MEM_READ if request.kind == "rd" else defs.OP_MEM_CLAIM
                header = Header(opcode, mask=defs.FULL_MASK, tag=request.tag, line=request.line).encode()
                self.sources["req"].queue.append(Packet(header, record=request))

    def written_bytes(self, request):
        """Byte mask of the line that a MemWrite writes."""
        sectors = 0
        for sector in defs.mask_sectors(request.mask):
            sectors |= 0xFFFF << (16 * sector)
        return sectors & request.byte_enables if request.byte_enables >= 0 else sectors

    # Checks at GDDR and the L1s

    def check_access(self, access):
        """Requests of one line are served in the order the filter grants them, which the ports do not show,
        so an access is paired with its request only when the answer comes. Accesses of one line must not
        overlap where one of them writes, since GPU memory does not order them."""
        line = access.line
        for other in self.gddr.accesses:
            if other.line == line and other.done < 0 and "wr" in (other.kind, access.kind):
                raise TestbenchError(f"GDDR {access.kind} of line {line:#x} while a {other.kind} of the line is "
                                     f"still open at GDDR")
        waiting = [request for request in self.by_line.get(line, []) if request.kind == access.kind]
        if not waiting:
            raise TestbenchError(f"GDDR {access.kind} of line {line:#x} with no host request waiting for it")
        if all(request.orphan for request in waiting):
            handler_cover.event("orphan_finishes_locally")
        handler_cover.event(f"gddr_{access.kind}")

    def match_access(self, request, data=None):
        """The completed GDDR access of the request's line that served it, taken out of the pool."""
        for access in self.gddr.accesses:
            if access.line != request.line or access.kind != request.kind or access.done < 0 \
                    or access.request is not None or access.accepted <= request.sent:
                continue
            if data is not None and access.image != data:
                continue
            if request.kind == "wr" and not self.write_matches(request, access):
                continue
            access.request = request
            request.gddr = access
            return access
        return None

    def check_write_data(self, access):
        access.written = [(data, strobes) for data, strobes in access.beats]

    def write_matches(self, request, access):
        if access.strobes != self.written_bytes(request):
            return False
        for beat, (data, strobes) in enumerate(access.written):
            for byte in range(64):
                if (strobes >> byte) & 1 and (data >> (8 * byte)) & 0xFF != request.data[64 * beat + byte]:
                    return False
        return True

    def inval_taken(self, line, offered):
        live = [request for request in self.by_line.get(line, []) if not request.orphan]
        if live and all(request.kind in ("rd", "claim") for request in live):
            self.presence_from.setdefault(line, offered)

    def inval_acked(self, line, cycle):
        self.inval_acks.setdefault(line, []).append(cycle)

    def take_invalidation(self, request, before=None):
        """Use up one acknowledged invalidation of the request's line that came after the request was sent.

        Requests of one line on REQ and WRT may be served in either order, so an invalidation is not
        tied to a request until one needs it.
        """
        if request.invalidated >= 0:
            return True
        acks = self.inval_acks.get(request.line, [])
        usable = [index for index, cycle in enumerate(acks)
                  if cycle > request.sent >= 0 and (before is None or cycle < before)]
        if not usable:
            return False
        # A claim has no access of its own, so it leaves the acknowledgements that GDDR accesses of the
        # line still waiting for their answers need, and takes one after the last such access if any.
        choice = usable[0]
        if before is None:
            pending = [access.accepted for access in self.gddr.accesses
                       if access.line == request.line and access.request is None and access.accepted >= 0]
            later = [index for index in usable if pending and acks[index] > max(pending)]
            if later:
                choice = later[0]
        request.invalidated = acks[choice]
        del acks[choice]
        return True

    # Answers

    def on_answer(self, packet, channel, cycle):
        header = Header.decode(packet.header)
        if header.opcode == defs.OP_RECALL:
            self.on_recall(header, cycle)
            return
        if header.opcode not in ANSWERS:
            raise TestbenchError(f"unexpected opcode {header.opcode:#x} from the device on {channel.upper()}")
        request = self.outstanding.pop(header.tag, None)
        if request is None:
            raise TestbenchError(f"answer {header.opcode:#x} with tag {header.tag}, which has no request outstanding")
        request.answered = cycle
        request.opcode = header.opcode
        request.err = header.err
        self.free_tags.append(header.tag)
        self.by_line[request.line].remove(request)
        if request.kind == "rd":
            data = None
            if header.opcode == defs.OP_MEM_READ_DATA:
                data = b"".join(slot.to_bytes(16, "little") for slot in packet.slots)
            request.answer_data = data
            access = self.match_access(request, data)
            if access is None:
                raise TestbenchError(f"MemRead tag {header.tag} of line {request.line:#x} answered opcode "
                                     f"{header.opcode:#x} with no GDDR read of the line after it that gave this answer")
            self._check_invalidated(request, access)
            expected_err = AXI_ERR.get(access.resp, 0)
            if expected_err:
                if header.opcode != defs.OP_MEM_ERROR or header.err != expected_err:
                    raise TestbenchError(f"MemRead tag {header.tag} of line {request.line:#x} answered opcode "
                                         f"{header.opcode:#x} err {header.err}; GDDR gave an error, expected "
                                         f"MemError with err {expected_err}")
                handler_cover.event("mem_error")
                return
            if header.opcode != defs.OP_MEM_READ_DATA or header.err or header.mask != defs.FULL_MASK \
                    or len(packet.slots) != 8:
                raise TestbenchError(f"MemRead tag {header.tag} answered opcode {header.opcode:#x} err {header.err} "
                                     f"mask {header.mask:#x} with {len(packet.slots)} slots, expected MemReadData "
                                     f"with mask 0xff and the line")
        elif request.kind == "claim":
            if header.opcode != defs.OP_MEM_CLAIM_DONE or header.err:
                raise TestbenchError(f"MemClaim tag {header.tag} answered opcode {header.opcode:#x} err {header.err}")
            if not self.take_invalidation(request):
                raise TestbenchError(f"MemClaimDone tag {header.tag} before an invalidation of line "
                                     f"{request.line:#x} was acknowledged for it")
        else:
            access = self.match_access(request)
            if access is None:
                raise TestbenchError(f"MemWriteDone tag {header.tag} of line {request.line:#x} with no completed "
                                     f"GDDR write of the line after it that wrote its bytes")
            self._check_invalidated(request, access)
            expected_err = AXI_ERR.get(access.resp, 0)
            if header.opcode != defs.OP_MEM_WRITE_DONE or header.err != expected_err:
                raise TestbenchError(f"MemWrite tag {header.tag} answered opcode {header.opcode:#x} err {header.err}, "
                                     f"expected MemWriteDone err {expected_err}")
            if expected_err:
                handler_cover.event("write_error")
            if request.byte_enables >= 0:
                handler_cover.event("partial_write")

    def _check_invalidated(self, request, access):
        if not self.take_invalidation(request, access.accepted):
            raise TestbenchError(f"GDDR {access.kind} of line {request.line:#x} for tag {request.tag} at cycle "
                                 f"{access.accepted} with no invalidation of the line acknowledged before it")

    def on_recall(self, header, cycle):
        region = header.line >> 3
        if header.line & 7:
            raise TestbenchError(f"Recall line {header.line:#x} is not the first line of a region")
        if header.tag in self.recalls:
            raise TestbenchError(f"Recall tag {header.tag} while that tracker's recall has no RecallAck")
        self.recalls[header.tag] = (region, header.mask, cycle)
        self.recall_log.append((region, header.mask, cycle))
        self.acks.append([cycle + self.rng.randint(*self.ack_delay), header.tag])
        handler_cover.event("recall")

    def _send_acks(self):
        if self.hold_acks or not self.link_up:
            return
        due = [ack for ack in self.acks if ack[0] <= self.cycle]
        for ack in due:
            self.acks.remove(ack)
            region, mask, _ = self.recalls.pop(ack[1])
            header = Header(defs.OP_RECALL_ACK, tag=ack[1]).encode()
            self.sources["rsp"].queue.append(Packet(header, record=("ack", region)))

    def _rsp_taken(self, record, cycle):
        if isinstance(record, tuple) and record[0] == "ack":
            region = record[1]
            self.recall_window.pop(region, None)
            for line in range(region << 3, (region + 1) << 3):
                self.presence_from.pop(line, None)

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

    def quiet(self):
        return not self.backlog and not self.outstanding and not self.recalls

    async def settle(self, limit=30000):
        await self.wait_for(self.quiet, limit, "every host request answered and every recall acknowledged")
        await self.cycles(20)

    def finish(self, name):
        self.check()
        handler_cover.export(name)
        kinds = {}
        for request in self.requests:
            if request.answered >= 0:
                kinds[request.kind] = kinds.get(request.kind, 0) + 1
        self.dut._log.info(f"{name}: answered {kinds}, {len(self.recall_log)} recalls, "
                           f"{self.lookups_checked} lookups checked, {self.cycle} cycles")

    def reset_host(self, cycles=6):
        self.host_reset_cycles = cycles

    # Cycle loop

    async def _loop(self):
        try:
            while True:
                self._drive()
                await ReadOnly()
                self._sample()
                await RisingEdge(self.dut.clk)
                self.cycle += 1
        except AssertionError as error:
            self.failure = f"cycle {self.cycle}: {error}"
            self.dut._log.error(self.failure)
        except Exception as error:  # noqa: BLE001
            self.failure = f"cycle {self.cycle}: testbench fault {error!r}"
            self.dut._log.error(self.failure)

    def _drive(self):
        dut = self.dut
        if self.host_reset_cycles:
            if not self.host_in_reset:
                self._host_reset()
            self.host_in_reset = True
            dut.host_rst_n.value = 0
        else:
            self.host_in_reset = False
            dut.host_rst_n.value = 1
        self._issue()
        self._send_acks()
        if self.link_up and not self.flush_sent:
            self.sources["rsp"].queue.append(Packet(Header(defs.OP_DEVICE_FLUSH_DONE).encode(), record="flush"))
            self.flush_sent = True
        for source in self.sources.values():
            source.drive()
        for sink in self.sinks.values():
            sink.drive()
        self.gddr.drive(dut)
        self.l1.drive(dut)
        self._drive_lookup()

    def _drive_lookup(self):
        dut = self.dut
        if self.lookup_offer is None and self.lookup_rate and self.rng.random() < self.lookup_rate:
            lines = self.lookup_lines or list(self.presence_from)
            if lines:
                self.lookup_offer = (self.rng.choice(lines), self.lookup_ident)
                self.lookup_ident = (self.lookup_ident + 1) & 0xFF
        dut.s_lookup_valid.value = int(self.lookup_offer is not None)
        if self.lookup_offer is not None:
            dut.s_lookup_line.value = self.lookup_offer[0]
            dut.s_lookup_id.value = self.lookup_offer[1]

    def _host_reset(self):
        """The host agent loses every request it had outstanding; their answers must never arrive."""
        for request in self.outstanding.values():
            request.orphan = True
        self.outstanding.clear()
        self.free_tags = list(range(PROXY_TAGS))
        self.backlog.clear()
        self.recalls.clear()
        self.acks.clear()
        for source in self.sources.values():
            source.clear()
        for sink in self.sinks.values():
            sink.cut()
        handler_cover.event("host_reset")

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        self.progress = False
        if self.host_reset_cycles:
            self.host_reset_cycles -= 1
        up = bool(int(dut.host_link_up.value)) and not self.host_in_reset
        if int(dut.host_link_down.value) and self.link_up:
            self._host_reset_link()
        self.link_up = up

        for name, source in self.sources.items():
            packet = source.sample()
            if packet is not None:
                record = packet.record
                if isinstance(record, HostRequest):
                    record.sent = cycle
                elif name == "rsp":
                    self._rsp_taken(record, cycle)
                self.progress = True
        if not self.host_in_reset:
            for name, sink in self.sinks.items():
                packet = sink.sample()
                if packet is not None:
                    self.on_answer(packet, name, cycle)
                    self.progress = True
        self.progress |= self.gddr.sample(dut, cycle)
        self.progress |= self.l1.sample(dut, cycle)
        self._sample_lookup(cycle)
        self._monitor_flit()

        waiting = not self.quiet() and not self.hold_acks
        if self.progress or not waiting:
            self.idle_cycles = 0
        else:
            self.idle_cycles += 1
            if self.idle_cycles > self.watchdog:
                raise TestbenchError(f"watchdog: nothing moved for {self.watchdog} cycles with "
                                     f"{len(self.outstanding)} host requests outstanding")

    def _host_reset_link(self):
        for request in self.outstanding.values():
            request.orphan = True
        self.outstanding.clear()
        self.free_tags = list(range(PROXY_TAGS))
        self.recalls.clear()
        self.acks.clear()

    def _sample_lookup(self, cycle):
        dut = self.dut
        if int(dut.s_lookup_valid.value) and int(dut.s_lookup_ready.value):
            line, ident = self.lookup_offer
            self.lookup_offer = None
            since = self.presence_from.get(line)
            self.lookups_open.append((ident, line, since is not None and since < cycle))
        if int(dut.m_lookup_valid.value):
            ident, line, must = self.lookups_open.popleft()
            if int(dut.m_lookup_id.value) != ident:
                raise TestbenchError(f"m_lookup id {int(dut.m_lookup_id.value)}, expected {ident}")
            self.lookups_checked += 1
            if must and not int(dut.m_lookup_host_held.value):
                raise TestbenchError(f"lookup of line {line:#x} answered not held after the line's invalidation for "
                                     f"a host MemRead or MemClaim was offered")

    def _monitor_flit(self):
        """Between a Recall on the link and its RecallAck, no answer for a line of its region may leave."""
        dut = self.dut
        if not int(dut.dev_tx_valid.value):
            return
        flit = Flit.decode(int(dut.dev_tx_flit.value))
        if not flit.word.sequenced:
            return
        self.flits += 1
        for index, kind in enumerate(flit.word.kinds):
            if kind not in (defs.KIND_RSP, defs.KIND_DAT, defs.KIND_SNP):
                continue
            header = Header.decode(flit.slot(index))
            if header.opcode == defs.OP_RECALL:
                self.recall_window[header.line >> 3] = self.flits
                continue
            if header.opcode in (defs.OP_MEM_READ_DATA, defs.OP_MEM_CLAIM_DONE, defs.OP_MEM_ERROR):
                request = self.outstanding.get(header.tag)
                if request is not None and request.line >> 3 in self.recall_window:
                    raise TestbenchError(f"answer {header.opcode:#x} tag {header.tag} for line {request.line:#x} "
                                         f"left in a flit after the Recall of its region and before its RecallAck")
                if request is not None and self.recall_log:
                    handler_cover.event("answer_before_recall_checked")
