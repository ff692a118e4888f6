"""Device, home and fabric models around the host agent's proxy and recall path."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import proxy_cover
from model import defs
from model.flit import Flit, Header
from model.link_channels import SLOT_MASK, Packet, Sink, Source

CLOCK_NS = 2.5
WATCHDOG_CYCLES = 4000
PROXY_TAGS = 128
RECALL_TAGS = 32
FABRIC_CREDITS = 8
CHANNELS = ("req", "snp", "rsp", "wrt", "dat")
ANSWER_OPCODES = (defs.OP_MEM_READ_DATA, defs.OP_MEM_CLAIM_DONE, defs.OP_MEM_ERROR)
RECALL_TXN_BASE = 0xA0
RECEIVE_CYCLES = 16


class TestbenchError(AssertionError):
    pass


def line_image(line, version=0):
    return bytes(((line * 7 + version * 13 + index) & 0xFF) for index in range(128))


def sector_int(image, sector):
    return int.from_bytes(image[16 * sector:16 * sector + 16], "little")


def half_int(image, half):
    return int.from_bytes(image[64 * half:64 * half + 64], "little")





@dataclass
class HomeTxn:
    txn: int
    kind: str
    line: int
    mask: int = defs.FULL_MASK
    data: bytes = b""
    issued: int = 0
    data_sent: int = 0
    accepted: int = -1
    retired: int = -1
    answered: int = -1
    err: int = 0
    beats: int = 0
    device_tag: int = -1
    done_sent: int = -1
    device_err: int = -1
    answer_flit: int = -1
    answer_cycle: int = -1
    answer_taken: int = -1
    recall_writeback: bool = False
    # an answer that left the device just before a device reset, which the host may or may not have taken
    unsure_done: int = -1
    unsure_err: int = -1


@dataclass
class SentAnswer:
    opcode: int
    tag: int
    line: int
    flit: int = -1
    flit_cycle: int = -1


class Device:
    """GDDR and the host-request handler and recall trackers of the device agent, as the link shows them."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.image = {}
        self.reset()
        self.answer_delay = (4, 40)
        self.error_lines = {}
        self.hold_answers = False
        self.hold_writes = False
        self.hold_reads = False
        self.flush_done = 0
        # the host agent flushes the device range after a reset of either agent, power-on included
        self.flush_expected = True
        self.acks = 0

    def reset(self):
        self.tags = {}
        self.pending = []
        self.recalls = {}
        self.sent = {"rsp": deque(), "dat": deque(), "snp": deque()}

    def read(self, line):
        return self.image.get(line) or line_image(line)

    # Requests from the host

    def on_request(self, packet, channel, cycle):
        env = self.env
        header = Header.decode(packet.header)
        if channel == "req" and header.opcode == defs.OP_READ_SECTORS:
            raise TestbenchError("ReadSectors arrived at the device")
        if channel == "rsp":
            self.on_response(header, cycle)
            return
        if channel == "dat":
            env.client_answers.append((header, packet.slots, cycle))
            return
        if header.opcode not in (defs.OP_MEM_READ, defs.OP_MEM_CLAIM, defs.OP_MEM_WRITE):
            raise TestbenchError(f"unexpected opcode {header.opcode:#x} on {channel.upper()} at the device")
        if header.tag >= PROXY_TAGS:
            raise TestbenchError(f"proxy tag {header.tag} out of range")
        if header.tag in self.tags:
            raise TestbenchError(f"proxy tag {header.tag} reused while its request ({self.tags[header.tag][0]:#x}) "
                                 f"has no answer")
        if header.partial or header.err:
            raise TestbenchError(f"proxy request with PARTIAL or ERR set: {packet.header:#034x}")
        kind = {defs.OP_MEM_READ: "rd", defs.OP_MEM_CLAIM: "claim", defs.OP_MEM_WRITE: "wr"}[header.opcode]
        home_txn = env.home.match_forward(kind, header.line, header.mask, cycle)
        if kind == "wr":
            sectors = defs.mask_sectors(header.mask)
            if len(packet.slots) != len(sectors):
                raise TestbenchError(f"MemWrite of line {header.line:#x} has {len(packet.slots)} data slots for "
                                     f"mask {header.mask:#04x}")
            image = bytearray(self.read(header.line))
            for slot, sector in zip(packet.slots, sectors):
                expected = sector_int(home_txn.data, sector)
                if slot != expected:
                    raise TestbenchError(f"MemWrite of line {header.line:#x} sector {sector} carries "
                                         f"{slot:#034x}, the home wrote {expected:#034x}")
                image[16 * sector:16 * sector + 16] = slot.to_bytes(16, "little")
            self.image[header.line] = bytes(image)
        home_txn.device_tag = header.tag
        self.tags[header.tag] = (header.line, kind, home_txn)
        due = cycle + self.rng.randint(*self.answer_delay)
        self.pending.append([due, header.tag])
        proxy_cover.event(f"device_{kind}")

    def answer(self, tag, cycle):
        env = self.env
        line, kind, home_txn = self.tags.pop(tag)
        err = self.error_lines.get(line, 0)
        if kind == "rd" and err:
            header = Header(defs.OP_MEM_ERROR, err=err, tag=tag, line=line).encode()
            channel, slots = "rsp", []
            proxy_cover.event("device_read_error")
        elif kind == "rd":
            header = Header(defs.OP_MEM_READ_DATA, mask=defs.FULL_MASK, tag=tag, line=line).encode()
            image = self.read(line)
            channel, slots = "dat", [sector_int(image, sector) for sector in range(8)]
            home_txn.data = image
        elif kind == "claim":
            header = Header(defs.OP_MEM_CLAIM_DONE, tag=tag, line=line).encode()
            channel, slots = "rsp", []
        else:
            header = Header(defs.OP_MEM_WRITE_DONE, err=err, tag=tag, line=line).encode()
            channel, slots = "rsp", []
            if err:
                proxy_cover.event("device_write_error")
        home_txn.device_err = err
        record = SentAnswer(Header.decode(header).opcode, tag, line)
        record.home_txn = home_txn
        env.sources[channel].queue.append(Packet(header, slots, record))

    def step(self, cycle):
        if self.hold_answers or not self.env.dev_up:
            return
        due = [entry for entry in self.pending if entry[0] <= cycle]
        for entry in due:
            line, kind, _ = self.tags[entry[1]]
            if (self.hold_writes and kind == "wr") or (self.hold_reads and kind != "wr"):
                continue
            self.pending.remove(entry)
            self.answer(entry[1], cycle)

    def taken(self, channel, packet, cycle):
        """The device port took a packet; log it for the flit monitor, or drop it while the link is down."""
        record = packet.record
        if not self.env.dev_up or record is None or channel not in self.sent:
            return
        self.sent[channel].append(record)
        record.taken = cycle
        if getattr(record, "home_txn", None) is not None:
            record.home_txn.answer_taken = cycle
        if isinstance(record, SentAnswer) and record.opcode == defs.OP_MEM_WRITE_DONE:
            record.home_txn.done_sent = cycle

    # Recalls

    def recall(self, region, mask, tag=None):
        if tag is None:
            tag = self.rng.choice([tag for tag in range(RECALL_TAGS) if tag not in self.recalls])
        if tag in self.recalls:
            raise TestbenchError(f"Recall on tag {tag}, whose recall is still outstanding")
        record = SentAnswer(defs.OP_RECALL, tag, region << 3)
        record.mask = mask
        record.region = region
        record.acked = False
        self.recalls[tag] = record
        self._send_recall(record)
        return record

    def _send_recall(self, record):
        header = Header(defs.OP_RECALL, mask=record.mask, tag=record.tag, line=record.region << 3).encode()
        self.env.sources["snp"].queue.append(Packet(header, [], record))

    def resend_recalls(self):
        for record in self.recalls.values():
            record.flit = -1
            self._send_recall(record)

    def on_response(self, header, cycle):
        env = self.env
        if header.opcode == defs.OP_RECALL_ACK:
            record = self.recalls.pop(header.tag, None)
            if record is None:
                raise TestbenchError(f"RecallAck tag {header.tag} with no recall outstanding")
            env.home.check_recall_ack(record, cycle)
            record.acked = True
            self.acks += 1
            proxy_cover.event("recall_ack")
        elif header.opcode == defs.OP_DEVICE_FLUSH_DONE:
            if not self.flush_expected:
                raise TestbenchError("DeviceFlushDone with no reset before it")
            env.home.check_flush_done(cycle)
            self.flush_expected = False
            self.flush_done += 1
            proxy_cover.event("device_flush_done")
        elif header.opcode in (defs.OP_READ_ERROR, defs.OP_WRITE_DONE):
            env.client_answers.append((header, [], cycle))
        else:
            raise TestbenchError(f"unexpected opcode {header.opcode:#x} on RSP at the device")


class Home:
    """The home of the device range: issues proxy requests, answers recalls and the device flush."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.next_txn = 0
        self.completed = {}
        self.stale_write_backs = 0
        self.reset()
        self.recall_delay = (2, 30)
        self.recall_writeback_rate = 0.0
        self.dirty_lines = {}
        self.hold_flush_done = False
        self.flush_releases = 0

    def reset(self):
        # requests of a reset host agent may still reach the device until it sees the link go down
        self.lost_by_line = getattr(self, "by_line", {})
        self.txns = {}
        self.by_line = {}
        self.backlog = deque()
        self.req_out = deque()
        self.dat_out = deque()
        self.rsp_out = deque()
        self.delivered = {}
        self.recall_lines = {}
        self.recall_done = {}
        self.flushes = deque()
        self.flush_reqs = []
        self.flush_dones = []
        self.most_flushes_unanswered = 0
        self.client_reads = deque()
        self.snp_out = deque()
        self.client_owned = set()
        self.snoops = {}
        self.write_backs = {}
        self.snooped_lines = set()
        self.next_snoop = 0

    def busy(self):
        return bool(self.txns or self.backlog or self.req_out or self.dat_out or self.rsp_out or self.snp_out
                    or self.snoops)

    def _txn(self):
        for _ in range(256):
            txn = self.next_txn
            self.next_txn = (self.next_txn + 1) & 0xFF
            if txn not in self.txns:
                return txn
        return None

    def issue(self, kind, line, mask=defs.FULL_MASK, data=None):
        """Queue a home request; it gets a transaction number once one is free."""
        record = HomeTxn(-1, kind, line, mask)
        if kind == "wr":
            record.data = data if data is not None else line_image(line, self.rng.randrange(1, 250))
        self.by_line.setdefault(line, []).append(record)
        self.backlog.append(record)
        return record

    def step(self, cycle):
        self._flush_step(cycle)
        while self.backlog:
            txn = self._txn()
            if txn is None:
                return
            record = self.backlog.popleft()
            record.txn = txn
            record.issued = cycle
            self.txns[txn] = record
            op = {"rd": defs.FAB_MEM_RD, "claim": defs.FAB_MEM_CLAIM, "wr": defs.FAB_MEM_WR}[record.kind]
            self.req_out.append(dict(op=op, txn=txn, line=record.line, mask=record.mask))
            if record.kind == "wr":
                for half in (0, 1):
                    sectors = (record.mask >> (4 * half)) & 0xF
                    if sectors:
                        self.dat_out.append(dict(kind=defs.FAB_DAT_MEM_WRITE, txn=txn, line=record.line, half=half,
                                                 sectors=sectors, dirty=sectors,
                                                 data=half_int(record.data, half)))

    def match_forward(self, kind, line, mask, cycle):
        """Pair a request arriving at the device with the home's transaction it forwards."""
        candidates = [record for record in self.by_line.get(line, [])
                      if record.device_tag < 0 and record.kind == kind and record.txn >= 0]
        if not candidates:
            lost = [record for record in self.lost_by_line.get(line, []) if record.device_tag < 0 and record.kind == kind]
            if lost:
                self.lost_by_line[line].remove(lost[0])
                proxy_cover.event("request_of_reset_host")
                return lost[0]
            raise TestbenchError(f"the device got a {kind} of line {line:#x} that the home did not issue")
        record = candidates[0]
        if kind == "wr" and record.mask != mask:
            raise TestbenchError(f"MemWrite of line {line:#x} has mask {mask:#04x}, the home's MemWr {record.mask:#04x}")
        queue = self.by_line[line]
        earlier = queue[:queue.index(record)]
        if kind in ("rd", "claim"):
            for other in earlier:
                if other.kind == "wr" and self._device_answer(other)[0] < 0:
                    raise TestbenchError(f"{kind} of line {line:#x} reached the device before the MemWriteDone of "
                                         f"the home's earlier MemWr (txn {other.txn})")
        else:
            for other in earlier:
                if other.kind == "wr" and other.device_tag < 0:
                    raise TestbenchError(f"MemWr of line {line:#x} overtook an earlier MemWr of the line "
                                         f"(txn {other.txn})")
        return record

    # From the agent

    def on_rsp(self, op, txn, err, cycle, data=0):
        env = self.env
        if op == defs.FAB_DEV_FLUSH_REQ:
            self.on_flush_req(cycle)
            return
        if op == defs.FAB_SNP_RESP:
            snoop = self.snoops.get(txn)
            if snoop is None:
                raise TestbenchError(f"SnpResp for snoop txn {txn}, which was not sent")
            snoop["resp"] = data
            self._snoop_step(txn)
            return
        if op == defs.FAB_COMP_ACK:
            return
        record = self.txns.get(txn)
        if record is None:
            raise TestbenchError(f"fabric response {op:#x} for txn {txn}, which has no transaction")
        if op == defs.FAB_MEM_CLAIM_DONE:
            self._expect(record, "claim", op)
            self._answered(record, cycle)
        elif op == defs.FAB_MEM_ERROR:
            self._expect(record, "rd", op)
            if record.beats:
                raise TestbenchError(f"MemError for txn {txn} after read data")
            _, device_err = self._device_answer(record)
            if err != device_err or not err:
                raise TestbenchError(f"MemError for txn {txn} has err {err}, the device gave {device_err}")
            self._answered(record, cycle)
            proxy_cover.event("home_mem_error")
        elif op == defs.FAB_MEM_WR_ACCEPT:
            self._expect(record, "wr", op)
            if record.accepted >= 0:
                raise TestbenchError(f"second MemWrAccept for txn {txn}")
            record.accepted = cycle
        elif op == defs.FAB_MEM_WR_RETIRED:
            self._expect(record, "wr", op)
            if record.accepted < 0:
                raise TestbenchError(f"MemWrRetired for txn {txn} before its MemWrAccept")
            done_sent, device_err = self._device_answer(record)
            if done_sent < 0:
                raise TestbenchError(f"MemWrRetired for txn {txn} before the device sent MemWriteDone")
            if err != device_err:
                raise TestbenchError(f"MemWrRetired for txn {txn} has err {err}, MemWriteDone had {device_err}")
            record.retired = cycle
            self._finish(record)
            if err:
                proxy_cover.event("home_write_error")
        else:
            raise TestbenchError(f"unexpected fabric response {op:#x} for txn {txn}")
        env.progress = True

    def _device_answer(self, record):
        if record.device_err < 0 and record.unsure_err >= 0:
            return record.unsure_done, record.unsure_err
        return record.done_sent, record.device_err

    def _expect(self, record, kind, op):
        if record.kind != kind:
            raise TestbenchError(f"fabric response {op:#x} for txn {record.txn}, a {record.kind}")

    def _answered(self, record, cycle):
        record.answered = cycle
        self.delivered[record.line] = self.delivered.get(record.line, 0) + 1
        self._finish(record)

    def _finish(self, record):
        self.completed[record.kind] = self.completed.get(record.kind, 0) + 1
        self.txns.pop(record.txn, None)
        self.by_line[record.line].remove(record)

    def on_dat(self, kind, txn, line, half, sectors, data, cycle, dirty=0):
        if kind == defs.FAB_DAT_SNP:
            snoop = self.snoops.get(txn)
            if snoop is None or snoop["line"] != line:
                raise TestbenchError(f"snoop data for txn {txn} line {line:#x}, which was not snooped")
            snoop["beats"].append((half, dirty, data))
            self._snoop_step(txn)
            return
        if kind == defs.FAB_DAT_WRITE_BACK:
            write_back = self.write_backs.get(txn)
            if write_back is None or write_back["line"] != line:
                raise TestbenchError(f"WriteBack data for txn {txn:#x} line {line:#x} with no WriteBack")
            write_back["beats"].append((half, dirty, data))
            self._write_back_step(txn)
            return
        if kind != defs.FAB_DAT_MEM_READ:
            raise TestbenchError(f"unexpected fabric data kind {kind:#x}")
        record = self.txns.get(txn)
        if record is None or record.kind != "rd":
            raise TestbenchError(f"MEM_READ data for txn {txn}, which has no read")
        if half != record.beats or sectors != 0xF or line != record.line:
            raise TestbenchError(f"MEM_READ beat of txn {txn}: half {half}, sectors {sectors:#x}, line {line:#x}; "
                                 f"expected half {record.beats}, sectors 0xf, line {record.line:#x}")
        if self._device_answer(record)[1] != 0:
            raise TestbenchError(f"MEM_READ data for txn {txn}, whose MemRead failed")
        expected = half_int(record.data, half)
        if data != expected:
            raise TestbenchError(f"MEM_READ half {half} of line {line:#x} differs from the device's MemReadData")
        record.beats += 1
        if record.beats == 2:
            self._answered(record, cycle)

    def on_req(self, op, txn, line, mask, recall, cycle):
        if op == defs.FAB_RECALL_LINE:
            if not recall or txn < RECALL_TXN_BASE:
                raise TestbenchError(f"RecallLine with recall {recall} and txn {txn:#x}")
            self.on_recall_line(txn, line, cycle)
            return
        if recall:
            raise TestbenchError(f"fabric request {op:#x} in the recall class")
        if op in (defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE):
            self.client_reads.append((op, txn, line, mask))
            return
        if op == defs.FAB_WRITE_BACK:
            self.write_backs[txn] = dict(line=line, mask=mask, beats=[], stale=line in self.snooped_lines)
            self._write_back_step(txn)
            return
        raise TestbenchError(f"unexpected fabric request {op:#x}")

    def on_recall_line(self, txn, line, cycle):
        env = self.env
        recall = next((record for record in env.device.recalls.values()
                       if record.region == line >> 3 and (record.mask >> (line & 7)) & 1), None)
        if recall is None:
            raise TestbenchError(f"RecallLine of line {line:#x}, which no outstanding Recall names")
        if recall.flit < 0:
            raise TestbenchError(f"RecallLine of line {line:#x} before its Recall was seen on the link")
        owed = sum(1 for answer in env.answers_seen if answer.line == line and answer.flit < recall.flit)
        if self.delivered.get(line, 0) < owed:
            raise TestbenchError(f"RecallLine of line {line:#x} before every proxy answer received ahead of the "
                                 f"Recall was delivered ({self.delivered.get(line, 0)} of {owed})")
        if owed:
            proxy_cover.event("recall_after_answers")
        self.recall_lines.setdefault(line, []).append(cycle)
        if line in self.client_owned:
            self.client_owned.discard(line)
            self.snooped_lines.add(line)
            snoop_txn = 0xC0 + self.next_snoop
            self.next_snoop = (self.next_snoop + 1) & 0x3F
            self.snoops[snoop_txn] = dict(line=line, recall_txn=txn, resp=None, beats=[])
            self.snp_out.append(dict(op=defs.FAB_SNP_INVALID, txn=snoop_txn, line=line))
            return
        writeback = None
        if line in self.dirty_lines or self.rng.random() < self.recall_writeback_rate:
            data = self.dirty_lines.pop(line, None)
            writeback = self.issue("wr", line, defs.FULL_MASK, data)
            writeback.recall_writeback = True
            env.all_writes.append(writeback)
            proxy_cover.event("recall_writeback")
        cocotb.start_soon(self._recall_done(txn, line, writeback))

    async def _recall_done(self, txn, line, writeback):
        env = self.env
        delay = self.rng.randint(*self.recall_delay)
        generation = env.host_generation
        while delay or (writeback is not None and writeback.accepted < 0):
            await RisingEdge(env.dut.clk)
            if env.host_generation != generation:
                return
            delay = max(delay - 1, 0)
        self.rsp_out.append(dict(op=defs.FAB_RECALL_DONE, txn=txn, state=0, mask=0, err=0, line=line))

    def _dirty_data(self, beats):
        """Dirty sectors of a line from its data beats, as a mask and a full-line image."""
        mask = 0
        image = bytearray(128)
        for half, dirty, data in beats:
            for index in range(4):
                if (dirty >> index) & 1:
                    sector = 4 * half + index
                    mask |= 1 << sector
                    image[16 * sector:16 * sector + 16] = ((data >> (128 * index)) & SLOT_MASK).to_bytes(16, "little")
        return mask, bytes(image)

    def _snoop_step(self, txn):
        """Once the SnpResp and its data are in, write the dirty sectors through the proxy, then RecallDone."""
        snoop = self.snoops[txn]
        if snoop["resp"] is None or (snoop["resp"] and not any(half == 1 for half, _, _ in snoop["beats"])):
            return
        del self.snoops[txn]
        mask, image = self._dirty_data(snoop["beats"])
        writeback = None
        if mask:
            writeback = self.issue("wr", snoop["line"], mask, image)
            writeback.recall_writeback = True
            self.env.all_writes.append(writeback)
            proxy_cover.event("recall_snoops_client")
        cocotb.start_soon(self._recall_done(snoop["recall_txn"], snoop["line"], writeback))

    def _write_back_step(self, txn):
        write_back = self.write_backs[txn]
        halves = {sector // 4 for sector in defs.mask_sectors(write_back["mask"])}
        if {half for half, _, _ in write_back["beats"]} != halves:
            return
        del self.write_backs[txn]
        line = write_back["line"]
        if write_back["stale"]:
            self.stale_write_backs += 1
            proxy_cover.event("stale_write_back")
        else:
            mask, image = self._dirty_data(write_back["beats"])
            self.env.all_writes.append(self.issue("wr", line, mask, image))
            self.client_owned.discard(line)
        self.rsp_out.append(dict(op=defs.FAB_WB_ACK, txn=txn, state=0, mask=0, err=0, line=line))

    def rsp_taken(self, beat, cycle):
        if beat["op"] == defs.FAB_RECALL_DONE:
            self.recall_done.setdefault(beat["line"], []).append(cycle)
        elif beat["op"] == defs.FAB_DEV_FLUSH_DONE:
            self.flush_dones.append(cycle)

    def check_recall_ack(self, record, cycle):
        for bit in range(8):
            if not (record.mask >> bit) & 1:
                continue
            line = (record.region << 3) | bit
            done = [when for when in self.recall_done.get(line, []) if when >= record.taken]
            if not done:
                raise TestbenchError(f"RecallAck tag {record.tag} before the home's RecallDone of line {line:#x}")
            for other in self.env.all_writes:
                if other.line == line and 0 <= other.accepted <= done[0] and self._device_answer(other)[0] < 0:
                    raise TestbenchError(f"RecallAck tag {record.tag} before the MemWriteDone of txn {other.txn} "
                                         f"(line {line:#x}), accepted before the line's RecallDone")
                if other.line == line and 0 <= other.accepted <= done[0]:
                    proxy_cover.event("recall_ack_after_write_done")

    # Device flush

    def flushes_unanswered(self):
        return len(self.flush_reqs) - len(self.flush_dones)

    def release_flush_done(self, count=1):
        """Let count more DevFlushDone go while hold_flush_done is set."""
        self.flush_releases += count

    def on_flush_req(self, cycle):
        env = self.env
        if not env.device.flush_expected:
            raise TestbenchError("DevFlushReq with no reset before it")
        for answer in env.answers_before_reset:
            if answer.home_txn.answered < 0 and answer.home_txn.txn in self.txns:
                raise TestbenchError(f"DevFlushReq before the answer of txn {answer.home_txn.txn} (line "
                                     f"{answer.line:#x}), received before the device reset, reached the home")
        self.flush_reqs.append(cycle)
        unanswered = self.flushes_unanswered()
        self.most_flushes_unanswered = max(self.most_flushes_unanswered, unanswered)
        if unanswered == 3:
            proxy_cover.event("three_flushes_unanswered")
        writes = [self.issue("wr", line, defs.FULL_MASK, data) for line, data in list(self.dirty_lines.items())]
        env.all_writes.extend(writes)
        self.dirty_lines.clear()
        self.flushes.append(dict(due=cycle + self.rng.randint(4, 40), writes=writes))

    def _flush_step(self, cycle):
        """Answer the oldest DevFlushReq once its delay has passed and its writebacks are accepted."""
        if not self.flushes:
            return
        flush = self.flushes[0]
        if cycle < flush["due"] or any(write.accepted < 0 for write in flush["writes"]):
            return
        if self.hold_flush_done:
            if not self.flush_releases:
                return
            self.flush_releases -= 1
        self.flushes.popleft()
        self.rsp_out.append(dict(op=defs.FAB_DEV_FLUSH_DONE, txn=0, state=0, mask=0, err=0, line=0))

    def check_flush_done(self, cycle):
        unanswered = self.flushes_unanswered()
        if unanswered:
            raise TestbenchError(f"DeviceFlushDone with {unanswered} of {len(self.flush_reqs)} DevFlushReq "
                                 f"unanswered by the home")
        if not self.flush_reqs or self.flush_reqs[-1] <= self.env.device_reset_cycle:
            raise TestbenchError("DeviceFlushDone with no DevFlushReq since the last reset")
        for write in self.env.all_writes:
            if 0 <= write.accepted <= self.flush_dones[-1] and self._device_answer(write)[0] < 0:
                raise TestbenchError(f"DeviceFlushDone before the MemWriteDone of txn {write.txn} (line "
                                     f"{write.line:#x}), accepted before the flush completed")

    # Client misses, held and then filled

    def answer_client_reads(self):
        for op, txn, line, mask in self.client_reads:
            state = defs.MOESI_S if op == defs.FAB_RD_SHARED else defs.MOESI_E
            if op == defs.FAB_RD_UNIQUE:
                self.client_owned.add(line)
            self.rsp_out.append(dict(op=defs.FAB_COMP, txn=txn, state=state, mask=mask, err=0, line=line))
            image = line_image(line)
            for half in (0, 1):
                sectors = (mask >> (4 * half)) & 0xF
                if sectors:
                    self.dat_out.append(dict(kind=defs.FAB_DAT_FILL, txn=txn, line=line, half=half, sectors=sectors,
                                             dirty=0, data=half_int(image, half)))
        self.client_reads.clear()


class Fabric:
    """Credits and beats on the host agent's fabric channels."""

    IN_FIELDS = {
        "req": ("op", "txn", "line", "mask"),
        "rsp": ("op", "txn", "state", "mask", "err"),
        "dat": ("kind", "txn", "line", "half", "sectors", "dirty", "data"),
        "snp": ("op", "txn", "line"),
    }

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.rng = env.rng
        self.hold = {"req": False, "recall": False, "rsp": False, "dat": False}
        self.hold_in = {"req": False, "rsp": False, "dat": False}
        self.return_rate = 0.8
        self.reset()

    def reset(self):
        self.credits = {name: 0 for name in self.IN_FIELDS}
        self.owed = {name: FABRIC_CREDITS for name in self.hold}
        self.agent_credits = {name: 0 for name in self.hold}
        self.pulsed = []
        self.sent = {}
        self.req_credits_returned = 0
        self.exhausted = set()

    def idle(self):
        dut = self.dut
        for name, fields in self.IN_FIELDS.items():
            getattr(dut, f"s_fab_{name}_valid").value = 0
            for name_field in fields:
                getattr(dut, f"s_fab_{name}_{name_field}").value = 0
        for name in ("m_fab_req_credit", "m_fab_req_recall_credit", "m_fab_rsp_credit", "m_fab_dat_credit"):
            getattr(dut, name).value = 0

    def drive(self):
        dut = self.dut
        home = self.env.home
        queues = {"req": home.req_out, "rsp": home.rsp_out, "dat": home.dat_out, "snp": home.snp_out}
        self.sent = {}
        for name, queue in queues.items():
            valid = getattr(dut, f"s_fab_{name}_valid")
            if queue and self.credits[name] > 0 and not self.hold_in.get(name):
                beat = queue.popleft()
                self.credits[name] -= 1
                valid.value = 1
                for name_field in self.IN_FIELDS[name]:
                    getattr(dut, f"s_fab_{name}_{name_field}").value = beat[name_field]
                self.sent[name] = beat
            else:
                valid.value = 0
                if queue and self.credits[name] == 0:
                    self.exhausted.add(f"in_{name}")
        self.pulsed = []
        for name, signal in (("req", dut.m_fab_req_credit), ("recall", dut.m_fab_req_recall_credit),
                             ("rsp", dut.m_fab_rsp_credit), ("dat", dut.m_fab_dat_credit)):
            if self.owed[name] > 0 and not self.hold[name] and self.rng.random() < self.return_rate:
                self.owed[name] -= 1
                self.pulsed.append(name)
                signal.value = 1
            else:
                signal.value = 0

    def spend(self, name):
        if self.agent_credits[name] <= 0:
            raise TestbenchError(f"host agent sent a {name} beat with no credit")
        self.agent_credits[name] -= 1
        if self.agent_credits[name] == 0:
            self.exhausted.add(f"out_{name}")

    def sample(self, cycle):
        dut = self.dut
        home = self.env.home
        for name in self.IN_FIELDS:
            if int(getattr(dut, f"s_fab_{name}_credit").value):
                self.credits[name] += 1
                if name == "req":
                    self.req_credits_returned += 1
        if "rsp" in self.sent:
            home.rsp_taken(self.sent["rsp"], cycle)
        if int(dut.m_fab_req_valid.value):
            recall = int(dut.m_fab_req_recall.value)
            self.spend("recall" if recall else "req")
            self.owed["recall" if recall else "req"] += 1
            home.on_req(int(dut.m_fab_req_op.value), int(dut.m_fab_req_txn.value), int(dut.m_fab_req_line.value),
                        int(dut.m_fab_req_mask.value), recall, cycle)
            self.env.progress = True
        if int(dut.m_fab_rsp_valid.value):
            self.spend("rsp")
            self.owed["rsp"] += 1
            home.on_rsp(int(dut.m_fab_rsp_op.value), int(dut.m_fab_rsp_txn.value), int(dut.m_fab_rsp_err.value),
                        cycle, int(dut.m_fab_rsp_data.value))
            self.env.progress = True
        if int(dut.m_fab_dat_valid.value):
            self.spend("dat")
            self.owed["dat"] += 1
            home.on_dat(int(dut.m_fab_dat_kind.value), int(dut.m_fab_dat_txn.value), int(dut.m_fab_dat_line.value),
                        int(dut.m_fab_dat_half.value), int(dut.m_fab_dat_sectors.value),
                        int(dut.m_fab_dat_data.value), cycle, int(dut.m_fab_dat_dirty.value))
            self.env.progress = True
        for name in self.pulsed:
            self.agent_credits[name] += 1
        for name in self.exhausted:
            proxy_cover.event(name)
        self.exhausted.clear()


class ProxyEnv:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(random.getrandbits(32))
        self.cycle = 0
        self.failure = None
        self.progress = False
        self.idle_cycles = 0
        self.watchdog = WATCHDOG_CYCLES
        self.sources = {name: Source(dut, "dev", name) for name in CHANNELS}
        self.sinks = {name: Sink(dut, "dev", name, self.rng, 0.9) for name in CHANNELS}
        self.device = Device(self)
        self.home = Home(self)
        self.fabric = Fabric(self)
        self.host_reset_cycles = 0
        self.dev_reset_cycles = 0
        self.host_in_reset = True
        self.dev_in_reset = True
        self.device_reset_cycle = -1
        self.host_generation = 0
        self.dev_up = False
        self.host_flits = 0
        self.answers_seen = []
        self.answers_before_reset = []
        self.all_writes = []
        self.client_answers = []
        self.recall_link_down = False

    async def start(self, phy_delay=4):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.phy_delay.value = phy_delay
        dut.host_rst_n.value = 0
        dut.dev_rst_n.value = 0
        dut.phy_rst_n.value = 0
        for name in ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata"):
            getattr(dut, name).value = 0
        self.fabric.idle()
        for source in self.sources.values():
            source.valid.value = 0
        for sink in self.sinks.values():
            sink.ready.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.phy_rst_n.value = 1
        dut.host_rst_n.value = 1
        dut.dev_rst_n.value = 1
        self.host_in_reset = False
        self.dev_in_reset = False
        cocotb.start_soon(self._loop())
        await self.wait_for(lambda: self.dev_up, 3000, "link up")
        await self.cycles(20)

    # Stimulus

    def read(self, line):
        return self.home.issue("rd", line)

    def claim(self, line):
        return self.home.issue("claim", line)

    def write(self, line, mask=defs.FULL_MASK, data=None):
        record = self.home.issue("wr", line, mask, data)
        self.all_writes.append(record)
        return record

    def reset_host(self, cycles=6):
        self.host_reset_cycles = cycles
        proxy_cover.event("host_reset")

    def reset_device(self, cycles=6):
        self.dev_reset_cycles = cycles
        proxy_cover.event("device_reset")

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
        return (not self.home.busy() and not self.device.tags and not self.device.recalls
                and not any(source.queue for source in self.sources.values()))

    async def settle(self, limit=30000):
        await self.wait_for(self.quiet, limit, "every proxy request and recall answered")
        await self.cycles(20)

    def finish(self, name):
        self.check()
        proxy_cover.export(name)
        self.dut._log.info(f"{name}: home transactions completed {self.home.completed}, "
                           f"{self.device.acks} RecallAcks, {len(self.home.recall_lines)} lines recalled, "
                           f"{self.device.flush_done} DeviceFlushDone, {self.cycle} cycles")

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
                self._host_reset_start()
            self.host_in_reset = True
            dut.host_rst_n.value = 0
            self.fabric.idle()
        else:
            self.host_in_reset = False
            dut.host_rst_n.value = 1
            self.home.step(self.cycle)
            self.fabric.drive()
        if self.dev_reset_cycles:
            if not self.dev_in_reset:
                self._device_reset_start()
            self.dev_in_reset = True
            dut.dev_rst_n.value = 0
        else:
            self.dev_in_reset = False
            dut.dev_rst_n.value = 1
        self.device.step(self.cycle)
        for source in self.sources.values():
            source.drive()
        for sink in self.sinks.values():
            sink.drive()

    def _host_reset_start(self):
        self.host_generation += 1
        self.device.flush_expected = True
        self.home.reset()
        self.fabric.reset()
        self.all_writes = []
        self.answers_seen = []
        self.answers_before_reset = []

    def _device_reset_start(self):
        # An answer counts as received once the host takes it from its receive buffer, which the ports do not
        # show, so only answers that arrived a while before the reset must reach the home before the flush.
        received = self.cycle - RECEIVE_CYCLES
        self.device_reset_cycle = self.cycle
        if self.dev_up:
            self.answers_before_reset = [answer for answer in self.answers_seen
                                         if 0 <= answer.flit_cycle <= received and answer.home_txn.answered < 0]
        for record in self.home.txns.values():
            if record.answer_flit < 0 or record.answer_cycle > received:
                if record.answer_taken >= 0 and record.device_err >= 0:
                    record.unsure_done = record.done_sent
                    record.unsure_err = record.device_err
                record.answer_taken = -1
                record.device_tag = -1
                record.done_sent = -1
                record.device_err = -1
        self.device.reset()
        self.device.flush_expected = True
        for source in self.sources.values():
            source.clear()
        for sink in self.sinks.values():
            sink.cut()

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        self.progress = False

        if self.host_reset_cycles:
            self.host_reset_cycles -= 1
        if self.dev_reset_cycles:
            self.dev_reset_cycles -= 1
            if not self.host_in_reset:
                self.fabric.sample(cycle)
            return

        up = int(dut.dev_link_up.value)
        if int(dut.dev_link_down.value) and self.dev_up:
            self._device_link_down()
        if up and not self.dev_up and self.recall_link_down:
            self.device.resend_recalls()
            self.recall_link_down = False
        self.dev_up = bool(up)

        if not self.host_in_reset:
            self.fabric.sample(cycle)

        for name, source in self.sources.items():
            packet = source.sample()
            if packet is not None:
                self.device.taken(name, packet, cycle)
                self.progress = True
        for name, sink in self.sinks.items():
            packet = sink.sample()
            if packet is not None:
                self.device.on_request(packet, name, cycle)
                self.progress = True

        self._monitor_flit()

        waiting = not self.quiet() and not self.device.hold_answers
        if self.progress or not waiting or any(self.fabric.hold.values()) or any(self.fabric.hold_in.values()):
            self.idle_cycles = 0
        else:
            self.idle_cycles += 1
            if self.idle_cycles > self.watchdog:
                raise TestbenchError(f"watchdog: nothing moved for {self.watchdog} cycles with "
                                     f"{len(self.home.txns)} home transactions and "
                                     f"{len(self.device.recalls)} recalls outstanding")

    def _device_link_down(self):
        """The device orphans what it holds for the host and sends its recalls again once up."""
        self.device.tags.clear()
        self.device.pending.clear()
        for name in ("rsp", "dat"):
            self.sources[name].clear()
        self.sources["snp"].clear()
        for sent in self.device.sent.values():
            sent.clear()
        for sink in self.sinks.values():
            sink.cut()
        self.recall_link_down = True
        proxy_cover.event("device_link_down")

    def _monitor_flit(self):
        dut = self.dut
        if not int(dut.host_rx_valid.value):
            return
        flit = Flit.decode(int(dut.host_rx_flit.value))
        if not flit.word.sequenced:
            return
        self.host_flits += 1
        for index, kind in enumerate(flit.word.kinds):
            channel = {defs.KIND_RSP: "rsp", defs.KIND_DAT: "dat", defs.KIND_SNP: "snp"}.get(kind)
            if channel is None:
                continue
            header = Header.decode(flit.slot(index))
            sent = self.device.sent[channel]
            if not sent:
                continue
            record = sent.popleft()
            if record.opcode != header.opcode or record.tag != header.tag:
                raise TestbenchError(f"flit monitor lost track of {channel.upper()}: saw opcode "
                                     f"{header.opcode:#x} tag {header.tag}, expected {record.opcode:#x} "
                                     f"tag {record.tag}")
            record.flit = self.host_flits
            record.flit_cycle = self.cycle
            if getattr(record, "home_txn", None) is not None:
                record.home_txn.answer_flit = self.host_flits
                record.home_txn.answer_cycle = self.cycle
            if record.opcode in ANSWER_OPCODES:
                self.answers_seen.append(record)
