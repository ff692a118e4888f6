"""Host-request handler tests through the device agent, with a 64-entry filter."""

import cocotb
from cocotbext.apb import ApbBus, ApbMaster

import handler_cover
from dv.top.ring import RING_ENABLE, fence, page_flush
from handler_env import HandlerEnv, TestbenchError
from recall_bound import RecallBound
from model import defs, error_logs
from model.flit import Header
from model.link_channels import Packet
from model.regs import Registers

SETS = 8
RING_BASE = 0x100000
RING_LOG_SIZE = 4
FLUSH_PAGES = 0x400000


async def started(dut):
    env = HandlerEnv(dut)
    await env.start()
    return env


def region_line(region, index):
    return (region << 3) | index


async def trusted_registers(dut):
    regs = Registers(ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk))
    trusted = regs.field("STATUS_FILTER_TRUSTED", 1 << 1)
    for _ in range(100):
        if await regs.read("STATUS") & trusted:
            return regs
    raise TestbenchError("STATUS.FILTER_TRUSTED still clear after DeviceFlushDone")


class CommandRing:
    """A command ring in GPU memory, written straight into the GDDR model by the driver."""

    def __init__(self, env, regs, base=RING_BASE, log_size=RING_LOG_SIZE):
        self.env = env
        self.regs = regs
        self.base = base
        self.log_size = log_size
        self.size = 1 << log_size
        self.tail = 0
        self.done = 0
        self.slots = [bytes(defs.CMD_BYTES)] * self.size
        self.flushes = []
        self._store()

    def _store(self):
        for block in range(self.size // 2):
            self.env.gddr.ring_image[self.base + 64 * block] = self.slots[2 * block] + self.slots[2 * block + 1]

    async def setup(self):
        await self.regs.write("RING_CONTROL", 0)
        await self.regs.write("RING_BASE_LO", self.base & 0xFFFFFFC0)
        await self.regs.write("RING_BASE_HI", self.base >> 32)
        await self.regs.write("RING_SIZE", self.log_size)
        await self.regs.write("RING_CONTROL", RING_ENABLE)

    async def post(self, *commands):
        for data in commands:
            self.slots[self.tail] = data
            self.tail = (self.tail + 1) % self.size
        self._store()
        await self.regs.write("RING_TAIL", self.tail)

    async def post_flush(self, page, size_64k=False):
        """A PAGE_FLUSH and a FENCE, so every post fills one 64-byte ring block."""
        shift = 16 if size_64k else 12
        address = FLUSH_PAGES + (page << shift)
        self.env.l1.pages_expected.append((address >> defs.LINE_SHIFT, 3 if size_64k else 2))
        self.flushes.append(self.tail)
        await self.post(page_flush(address, defs.CMD_SIZE_64K if size_64k else defs.CMD_SIZE_4K, irq=False),
                        fence(irq=False))

    async def wait_done(self, limit=6000):
        """Poll RING_DONE until it reaches the tail; a flush must not complete before its page is acknowledged."""
        start = self.env.cycle
        while self.env.cycle - start < limit:
            done = await self.regs.read("RING_DONE") & 0xFFFF
            passed = (done - self.done) % self.size
            completed = sum(1 for index in self.flushes if (index - self.done) % self.size < passed)
            if len(self.env.l1.page_acks) < completed:
                raise TestbenchError(f"RING_DONE {done} passed a PAGE_FLUSH whose page invalidation was not "
                                     f"acknowledged yet")
            if done == self.tail:
                self.done = done
                self.flushes.clear()
                self.env.l1.page_acks.clear()
                return
            await self.env.cycles(8)
        raise TestbenchError(f"RING_DONE did not reach the tail {self.tail} in {limit} cycles")


def random_requests(env, regions, count, write_share=0.35, claim_share=0.15):
    rng = env.rng
    for _ in range(count):
        line = region_line(rng.choice(regions), rng.randrange(8))
        choice = rng.random()
        if choice < write_share:
            enables = rng.getrandbits(128) if rng.random() < 0.2 else -1
            env.write(line, rng.choice((0xFF, 0x0F, rng.randrange(1, 256))), enables)
        elif choice < write_share + claim_share:
            env.claim(line)
        else:
            env.read(line)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def random_host_requests(dut):
    """MemRead, MemClaim and MemWrite over 96 regions, so recalls never stop, with lookups of held lines."""
    env = await started(dut)
    regions = [0x4000 + index for index in range(96)]
    env.lookup_rate = 0.5
    for _ in range(10):
        env.gddr.latency = env.rng.choice(((1, 8), (4, 60), (40, 200)))
        env.l1.delay = env.rng.choice(((1, 4), (1, 30)))
        random_requests(env, regions, 50)
        await env.cycles(300)
    env.lookup_rate = 0.0
    await env.settle()
    env.finish("random_host_requests")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def per_line_order(dut):
    """Writes, reads and claims of one line back to back are served in arrival order."""
    env = await started(dut)
    env.gddr.latency = (1, 120)
    lines = [region_line(0x5000 + index, index % 8) for index in range(8)]
    for _ in range(6):
        for line in lines:
            sequence = env.rng.sample(["wr", "rd", "rd", "wr", "claim", "wr", "rd"], 5)
            for kind in sequence:
                if kind == "wr":
                    env.write(line, env.rng.randrange(1, 256))
                elif kind == "rd":
                    env.read(line)
                else:
                    env.claim(line)
        await env.cycles(200)
    await env.settle()
    env.finish("per_line_order")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def gddr_errors(dut):
    """SLVERR and DECERR from GPU memory: MemError for reads, MemWriteDone with the code for writes."""
    env = await started(dut)
    lines = [region_line(0x6000 + index, index) for index in range(6)]
    env.gddr.error_lines = {lines[0]: defs.RESP_SLVERR, lines[1]: defs.RESP_DECERR, lines[2]: defs.RESP_SLVERR}
    for _ in range(4):
        for line in lines:
            env.read(line)
            env.write(line)
            env.claim(line)
    await env.settle()
    env.finish("gddr_errors")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def out_of_order_gddr(dut):
    """GDDR answers in any order across IDs with latencies from 1 to 300 cycles."""
    env = await started(dut)
    env.gddr.latency = (1, 300)
    regions = [0x7000 + index for index in range(6)]
    random_requests(env, regions, 200, write_share=0.4)
    await env.settle()
    env.finish("out_of_order_gddr")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def parking_and_replay(dut):
    """Reads of 40 regions crowding two sets: they park behind recalls and replay after each RecallAck."""
    env = await started(dut)
    regions = [set_index + SETS * step for set_index in (1, 2) for step in range(20)]
    env.ack_delay = (20, 150)
    for region in regions:
        env.read(region_line(region, env.rng.randrange(8)))
        env.claim(region_line(region, env.rng.randrange(8)))
    await env.settle()
    if len(env.recall_log) < len(regions) - 2 * 8:
        raise TestbenchError(f"only {len(env.recall_log)} recalls for {len(regions)} regions in two sets")
    env.finish("parking_and_replay")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def write_trackers_with_reads_parked(dut):
    """112 MemReads parked on a full set whose recall waits: MemWrites still complete on their own trackers."""
    env = await started(dut)
    set_regions = [SETS * step for step in range(1, 9)]
    for region in set_regions:
        env.read(region_line(region, 0))
    await env.settle()
    env.hold_acks = True
    parked = [env.read(region_line(SETS * step, index)) for step in range(9, 23) for index in range(8)]
    await env.wait_for(lambda: env.recalls, 2000, "the victim recall")
    await env.cycles(400)
    if any(request.answered >= 0 for request in parked):
        raise TestbenchError("a MemRead of the full set was answered while its recall waited for RecallAck")
    handler_cover.event("parked_reads")
    writes = [env.write(region_line(0x7800 + index, index % 8)) for index in range(16)]
    await env.wait_for(lambda: all(request.answered >= 0 for request in writes), 4000,
                       "16 MemWrites answered with 112 MemReads parked")
    handler_cover.event("writes_past_parked")
    env.hold_acks = False
    await env.settle()
    env.finish("write_trackers_with_reads_parked")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def orphans_at_link_down(dut):
    """The host agent is reset while reads wait on GDDR: they are orphaned, and tags reused after bring-up get
    only their own answers."""
    env = await started(dut)
    env.gddr.latency = (300, 400)
    old = [env.read(region_line(0x7100 + index, index % 8)) for index in range(40)]
    old_lines = {request.line for request in old}
    await env.wait_for(lambda: sum(1 for access in env.gddr.accesses if access.line in old_lines) >= 20, 3000,
                       "reads at GDDR")
    env.reset_host(8)
    await env.cycles(20)
    await env.wait_for(lambda: env.link_up, 3000, "link up after the host reset")
    env.gddr.latency = (1, 20)
    new = [env.claim(region_line(0x7300 + index, index % 8)) if index % 2 else env.read(region_line(0x7300 + index, 3))
           for index in range(40)]
    await env.settle()
    if any(request.answered < 0 for request in new):
        raise TestbenchError("a request sent after bring-up got no answer")
    await env.cycles(600)
    env.finish("orphans_at_link_down")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def recall_after_answers(dut):
    """Every region of a full set has a read waiting on GDDR when a ninth region needs a victim: the Recall
    leaves only after the victim's answers."""
    env = await started(dut)
    for round_index in range(6):
        set_index = round_index % SETS
        base = 0x8000 + round_index * 16 * SETS + set_index
        env.gddr.latency = (150, 300)
        for step in range(8):
            env.read(region_line(base + SETS * step, step))
            env.claim(region_line(base + SETS * step, (step + 1) % 8))
        await env.cycles(60)
        env.gddr.latency = (1, 10)
        env.read(region_line(base + SETS * 8, 0))
        await env.settle()
    if not env.recall_log:
        raise TestbenchError("no recall")
    env.finish("recall_after_answers")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def parked_read_sees_later_write(dut):
    """A MemWrite that arrives while a MemRead of its line is parked is performed first, and the read returns
    its data."""
    env = await started(dut)
    for region in [SETS * step + 3 for step in range(8)]:
        env.read(region_line(region, 0))
    await env.settle()
    env.hold_acks = True
    for round_index in range(4):
        line = region_line(SETS * (8 + round_index) + 3, 5)
        read = env.read(line)
        await env.wait_for(lambda: env.recalls, 2000, "the victim recall")
        await env.cycles(100)
        if read.answered >= 0:
            raise TestbenchError("a MemRead of a full set was answered while its recall waited for RecallAck")
        write = env.write(line)
        await env.wait_for(lambda: write.answered >= 0, 2000, "the MemWrite past the parked MemRead")
        env.hold_acks = False
        await env.wait_for(lambda: read.answered >= 0, 2000, "the parked MemRead after RecallAck")
        env.hold_acks = True
        if read.answer_data != write.data:
            raise TestbenchError(f"the parked MemRead of line {line:#x} did not return the MemWrite performed "
                                 f"while it was parked")
    env.hold_acks = False
    await env.settle()
    env.finish("parked_read_sees_later_write")


DEVICE_COUNTERS = ("CNT_READS", "CNT_READS_MERGED", "CNT_FOLLOWUPS", "CNT_READ_REQS", "CNT_SECTORS_REQ",
                   "CNT_SECTORS_RX", "CNT_SECTORS_DISCARDED", "CNT_WRITES", "FILTER_VALID", "FILTER_HIGH",
                   "CNT_RECALLS", "CNT_RECALLS_DONE", "RECALLS_IN_FLIGHT", "CNT_VICTIM_WAITS", "CNT_HOST_REQS",
                   "CNT_HOST_PARKED")
SHADOW_OFFSET = 0x200


async def check_counters(regs, expected, when):
    wrong = []
    for name in DEVICE_COUNTERS:
        value = await regs.read(name)
        if value != expected.get(name, 0):
            wrong.append(f"{name} {value} (expected {expected.get(name, 0)})")
        shadow = await regs.apb.read(regs.offset(name) + SHADOW_OFFSET)
        shadow = int.from_bytes(shadow, "little") if isinstance(shadow, (bytes, bytearray)) else int(shadow)
        if shadow:
            wrong.append(f"{name} shadow {shadow} before any snapshot")
    if wrong:
        raise TestbenchError(f"{when}: " + ", ".join(wrong))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def counters_from_reset(dut):
    """Device counters read zero after bring-up, then count exactly the host requests sent, with no
    CNT_CONTROL write at any point."""
    env = await started(dut)
    regs = await trusted_registers(dut)

    # Before any traffic
    await check_counters(regs, {}, "after bring-up")

    # Reads and claims of 12 regions, at most two per set, so nothing parks or recalls
    regions = [0x9000 + index for index in range(12)]
    lines = [region_line(region, env.rng.randrange(8)) for region in regions]
    for index, line in enumerate(lines):
        env.read(line)
        if index % 3 == 0:
            env.claim(line)
        if index % 4 == 1:
            env.read(region_line(line >> 3, (line + 3) & 7))
    await env.settle()

    # We write only lines the reads made present, because a MemWrite to a line the trusted filter does
    # not cover is logged as a protocol error
    for line in lines[:8]:
        env.write(line, env.rng.choice((0xFF, 0x3C)))
    for line in lines[6:]:
        env.claim(line)
        env.write(line)
    await env.settle()

    if env.recall_log:
        raise TestbenchError(f"{len(env.recall_log)} recalls with only {len(regions)} regions in use")
    answered = [request for request in env.requests if request.answered >= 0]
    if len(answered) != len(env.requests):
        raise TestbenchError(f"{len(env.requests) - len(answered)} requests never answered")
    inserted = {request.line >> 3 for request in answered if request.kind in ("rd", "claim")}
    expected = {
        "CNT_HOST_REQS": len(answered),
        "FILTER_VALID": len(inserted),
        "FILTER_HIGH": len(inserted),
    }
    await check_counters(regs, expected, "after traffic")
    counts = {kind: sum(1 for request in answered if request.kind == kind) for kind in ("rd", "claim", "wr")}
    dut._log.info(f"counters match {counts} over {len(inserted)} regions")
    env.finish("counters_from_reset")


def device_regs(dut):
    return Registers(ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk))


async def send_and_wait(env, channel, header, slots=()):
    packet = Packet(header, list(slots))
    env.sources[channel].queue.append(packet)
    await env.wait_for(lambda: packet not in env.sources[channel].queue, 2000, f"{channel.upper()} packet taken")
    await env.cycles(60)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def protocol_error_log(dut):
    """Each packet the device agent must refuse logs its line or tag as the first protocol error, and later
    ones only add to COUNT; a write to CODE clears the log."""
    env = await started(dut)
    regs = device_regs(dut)
    apb = regs.apb
    high_line = (0x1ABC << 32) | 0x12345678
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "after bring-up")

    # a Recall sent to the device, then two more errors
    await send_and_wait(env, "snp", Header(defs.OP_RECALL, mask=0xFF, tag=2, line=high_line & ~7).encode())
    await error_logs.check_log(apb, error_logs.PROTOCOL, defs.ERR_PROTOCOL, high_line & ~7, 0, "SNP packet")
    await send_and_wait(env, "rsp", Header(defs.OP_RECALL_ACK, tag=9).encode())
    await send_and_wait(env, "rsp", Header(defs.OP_MEM_READ, tag=3, line=0x40).encode())
    await error_logs.check_log(apb, error_logs.PROTOCOL, defs.ERR_PROTOCOL, high_line & ~7, 2,
                               "SNP packet, RecallAck for no recall and a MemRead on RSP")
    await error_logs.clear_log(apb, error_logs.PROTOCOL)
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "after the write to CODE")

    # one error of each kind alone
    cases = (
        ("RecallAck for no recall", "rsp", Header(defs.OP_RECALL_ACK, tag=21).encode(), (), 21),
        ("RSP opcode no unit takes", "rsp", Header(defs.OP_MEM_READ, tag=5, line=high_line).encode(), (), 5),
        ("REQ opcode the handler does not serve", "req",
         Header(defs.OP_READ_SECTORS, mask=0x01, tag=7, line=high_line + 1).encode(), (), high_line + 1),
        ("WRT packet that is not a MemWrite", "wrt",
         Header(defs.OP_WRITE_SECTORS, mask=0x01, tag=8, line=high_line + 2).encode(), (0x5A,), high_line + 2),
    )
    # every case runs, and the wrong ones are reported together
    wrong = []
    for what, channel, header, slots, address in cases:
        await send_and_wait(env, channel, header, slots)
        try:
            await error_logs.check_log(apb, error_logs.PROTOCOL, defs.ERR_PROTOCOL, address, 0, what)
        except AssertionError as error:
            wrong.append(str(error))
        await error_logs.clear_log(apb, error_logs.PROTOCOL)

    # a MemWrite of a line the trusted filter does not cover
    uncovered = region_line(0xA800, 5)
    write = env.write(uncovered)
    await env.wait_for(lambda: write.answered >= 0, 4000, "MemWriteDone of the uncovered line")
    await env.cycles(20)
    try:
        await error_logs.check_log(apb, error_logs.PROTOCOL, defs.ERR_PROTOCOL, uncovered, 0, "uncovered MemWrite")
    except AssertionError as error:
        wrong.append(str(error))
    await error_logs.clear_log(apb, error_logs.PROTOCOL)

    # regular traffic afterwards logs nothing
    for index in range(8):
        env.read(region_line(0xA000 + index, index))
    await env.settle()
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "after regular traffic")
    if wrong:
        raise TestbenchError("; ".join(wrong))
    env.finish("protocol_error_log")


async def check_recall_counts(regs, done, in_flight, when):
    seen = (await regs.read("CNT_RECALLS_DONE"), await regs.read("RECALLS_IN_FLIGHT"))
    if seen != (done, in_flight):
        raise TestbenchError(f"{when}: CNT_RECALLS_DONE {seen[0]}, RECALLS_IN_FLIGHT {seen[1]}, expected {done} "
                             f"and {in_flight}")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def recall_ack_tag_above_trackers(dut):
    """A RecallAck whose TAG has a bit set above the recall tracker index names no recall, even when its low
    bits name a tracker waiting for its RecallAck: it is a protocol error with its whole TAG logged, and the
    recall stays outstanding until its own RecallAck."""
    env = await started(dut)
    regs = device_regs(dut)
    apb = regs.apb
    victim_sets = range(6)
    for set_index in victim_sets:
        for step in range(8):
            env.read(region_line(set_index + SETS * step, 0))
    await env.settle()

    # One victim recall per set, all held, so that trackers 0 to 5 wait for their RecallAcks
    env.hold_acks = True
    parked = [env.read(region_line(set_index + SETS * 8, 1)) for set_index in victim_sets]
    await env.wait_for(lambda: len(env.recalls) == len(victim_sets), 4000, "a victim recall in each full set")
    await env.cycles(40)
    tracker = 5
    if tracker not in env.recalls:
        raise TestbenchError(f"recall trackers {sorted(env.recalls)} wait for RecallAck, tracker {tracker} is not "
                             f"among them")
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "with six recalls outstanding")

    # TAG 0x025 and 0x805 both end in tracker 5
    strays = (0x020 | tracker, 0x800 | tracker)
    for later, tag in enumerate(strays):
        await send_and_wait(env, "rsp", Header(defs.OP_RECALL_ACK, tag=tag).encode())
        await error_logs.check_log(apb, error_logs.PROTOCOL, defs.ERR_PROTOCOL, strays[0], later,
                                   f"RecallAck with TAG {tag:#x} while tracker {tracker} waits")
    answered = [request.line for request in parked if request.answered >= 0]
    if answered:
        raise TestbenchError(f"parked MemReads of lines {[hex(line) for line in answered]} answered before any "
                             f"RecallAck of an outstanding recall")
    await check_recall_counts(regs, 0, len(victim_sets), "after the RecallAcks with high TAG bits")

    # The recalls' own RecallAcks complete them and are no errors
    env.hold_acks = False
    await env.wait_for(lambda: all(request.answered >= 0 for request in parked), 4000,
                       "the parked MemReads after their RecallAcks")
    await env.settle()
    await check_recall_counts(regs, len(victim_sets), 0, "after every recall's own RecallAck")
    await error_logs.check_log(apb, error_logs.PROTOCOL, defs.ERR_PROTOCOL, strays[0], len(strays) - 1,
                               "after every recall's own RecallAck")
    env.finish("recall_ack_tag_above_trackers")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def memory_error_log(dut):
    """GPU memory errors for host requests log the first one's code and line and count the rest."""
    env = await started(dut)
    apb = device_regs(dut).apb
    lines = [region_line(0xB000 + index, index) for index in range(4)]
    env.gddr.error_lines = {lines[0]: defs.RESP_SLVERR, lines[1]: defs.RESP_DECERR, lines[2]: defs.RESP_SLVERR}
    await error_logs.check_empty(apb, error_logs.MEMORY, "after bring-up")

    first = env.read(lines[0])
    await env.wait_for(lambda: first.answered >= 0, 4000, "MemError of the first read")
    await env.cycles(20)
    await error_logs.check_log(apb, error_logs.MEMORY, defs.ERR_SLVERR, lines[0], 0, "one SLVERR read")

    # one request at a time, so every error is in a cycle of its own
    later = 0
    # the MemWrite is of a line the first read made present, since an uncovered one is a protocol error
    for request in (lambda: env.read(lines[1]), lambda: env.write(lines[0]), lambda: env.read(lines[3]),
                    lambda: env.read(lines[2])):
        issued = request()
        await env.wait_for(lambda: issued.answered >= 0, 4000, f"answer to line {issued.line:#x}")
        later += int(issued.line in env.gddr.error_lines)
    await env.cycles(20)
    await error_logs.check_log(apb, error_logs.MEMORY, defs.ERR_SLVERR, lines[0], later, "four more requests")

    await error_logs.clear_log(apb, error_logs.MEMORY)
    issued = env.read(lines[1])
    await env.wait_for(lambda: issued.answered >= 0, 4000, "DECERR read after the clear")
    await env.cycles(20)
    await error_logs.check_log(apb, error_logs.MEMORY, defs.ERR_DECERR, lines[1], 0, "DECERR after the clear")
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "memory errors only")
    await env.settle()
    env.finish("memory_error_log")


# A MemReadData takes a header and eight sector slots, four slots a flit
LINK_ANSWER_RATE = 4 / 9


@cocotb.test(timeout_time=400, timeout_unit="us")
async def recall_bound_under_answer_stream(dut):
    """MemReads of 42 regions in seven sets keep answers leaving in every cycle the link allows, while a
    ninth region of a full set, read together with every region of that set, makes the device recall a
    victim. Each Recall is offered within the bound from its pick and the last answer it follows, and the
    read parked on the set is answered after the RecallAck."""
    env = await started(dut)
    env.gddr.latency = (1, 6)
    env.gddr.ready_rate = 1.0
    env.l1.delay = (1, 2)
    env.l1.ready_rate = 1.0
    rng = env.rng
    monitor = RecallBound(dut, lambda tag: env.outstanding[tag].line >> 3 if tag in env.outstanding else None)
    watcher = cocotb.start_soon(monitor.run())
    stream_regions = [0xC000 + set_index + SETS * step for set_index in range(1, SETS) for step in range(6)]
    set_regions = [0xC000 + SETS * step for step in range(8)]
    for region in set_regions:
        env.read(region_line(region, 0))
    await env.settle()

    running = {"on": True}

    async def stream():
        while running["on"]:
            while len(env.backlog) < 16:
                env.read(region_line(rng.choice(stream_regions), rng.randrange(8)))
            await env.cycles(1)

    feeder = cocotb.start_soon(stream())
    await env.cycles(300)
    stream_start = (monitor.cycle, monitor.taken["dat"])
    next_region = 0xC000 + SETS * 8
    rounds = 6
    for _ in range(rounds):
        for region in set_regions:
            env.read(region_line(region, rng.randrange(8)))
        recalls = len(env.recall_log)
        parked = env.read(region_line(next_region, 0))
        await env.wait_for(lambda: len(env.recall_log) > recalls and parked.answered >= 0, 6000,
                           f"the recall and the parked read of region {next_region:#x}")
        victim, _, recall_cycle = env.recall_log[recalls]
        if parked.answered <= recall_cycle:
            raise TestbenchError(f"the read of region {next_region:#x} was answered before the Recall of its set")
        set_regions = [region for region in set_regions if region != victim] + [next_region]
        next_region += SETS
        await env.cycles(200)
    rate = (monitor.taken["dat"] - stream_start[1]) / max(monitor.cycle - stream_start[0], 1)
    running["on"] = False
    await feeder
    await env.settle()
    await env.cycles(20)
    monitor.running = False
    await watcher
    failures = monitor.check()
    dut._log.info(f"{len(monitor.checked)} Recalls checked; {rate:.3f} MemReadData a cycle during the stream, "
                  f"where the link carries at most {LINK_ANSWER_RATE:.3f}")
    if failures:
        raise TestbenchError("; ".join(failures[:4]))
    if rate < 0.8 * LINK_ANSWER_RATE:
        raise TestbenchError(f"the answer stream reached only {rate:.3f} MemReadData a cycle")
    if len(monitor.checked) < rounds:
        raise TestbenchError(f"only {len(monitor.checked)} Recalls offered in {rounds} rounds")
    env.finish("recall_bound_under_answer_stream")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def command_fetch_between_host_reads(dut):
    """A command fetch waits for GPU memory behind 64 MemReads: round robin lets it go next to their bursts."""
    env = await started(dut)
    regs = await trusted_registers(dut)
    ring = CommandRing(env, regs)
    await ring.setup()
    env.gddr.latency = (20, 60)
    for round_index in range(4):
        env.gddr.ar_hold = True
        regions = [0xA000 + 8 * round_index + index for index in range(8)]
        reads = [env.read(region_line(region, index)) for region in regions for index in range(8)]
        await env.wait_for(lambda: all(request.sent >= 0 for request in reads), 2000, "every MemRead sent")
        await env.cycles(300)
        await ring.post(fence(irq=False), fence(irq=False))
        await env.cycles(60)
        released = env.cycle
        env.gddr.ar_hold = False
        await env.wait_for(lambda: any(cycle >= released and ident >= defs.MEM_ID_MAINT
                                       for cycle, ident in env.gddr.ar_log), 2000, "the command fetch")
        await env.cycles(100)
        order = [ident >= defs.MEM_ID_MAINT for cycle, ident in env.gddr.ar_log if cycle >= released]
        ahead = order.index(True)
        # The burst already offered when AR stalled must stay offered, so one handler burst may sit in front of
        # the fetch besides the one round robin allows
        if ahead > 2:
            raise TestbenchError(f"round {round_index}: {ahead} handler bursts went ahead of a waiting command fetch")
        if order.count(False) <= ahead + 4:
            raise TestbenchError(f"round {round_index}: too few handler bursts were waiting to test the fetch")
        handler_cover.event("fetch_between_bursts")
        await ring.wait_done()
        await env.settle()
    env.finish("command_fetch_between_host_reads")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def page_flushes_with_host_traffic(dut):
    """Page flushes from the command ring share GPU memory and the L1 invalidations with random host requests."""
    env = await started(dut)
    regs = await trusted_registers(dut)
    ring = CommandRing(env, regs)
    await ring.setup()
    regions = [0xB000 + index for index in range(24)]
    for round_index in range(8):
        env.gddr.latency = env.rng.choice(((1, 8), (4, 60)))
        env.l1.delay = env.rng.choice(((1, 4), (1, 30)))
        random_requests(env, regions, 40)
        for page in range(3):
            await ring.post_flush(3 * round_index + page, size_64k=page == 2)
        await env.cycles(env.rng.randrange(20, 200))
        await ring.wait_done()
    await env.settle()
    if env.l1.pages_expected:
        raise TestbenchError(f"{len(env.l1.pages_expected)} page flushes never invalidated their page")
    env.finish("page_flushes_with_host_traffic")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def ring_alone_from_reset(dut):
    """With no host request after reset, the engine's fetches and page invalidations are the first to use GPU
    memory and the L1 port, and every command completes."""
    env = await started(dut)
    regs = await trusted_registers(dut)
    ring = CommandRing(env, regs)
    await ring.setup()
    await ring.post(fence(irq=False), fence(irq=False))
    await ring.wait_done(2000)
    for page in range(4):
        await ring.post_flush(page, size_64k=page % 2 == 1)
        await ring.wait_done(2000)
    if env.gddr.accesses or len(env.gddr.fetches) < 5:
        raise TestbenchError(f"{len(env.gddr.accesses)} handler accesses and {len(env.gddr.fetches)} command "
                             f"fetches, expected only fetches")
    env.finish("ring_alone_from_reset")
