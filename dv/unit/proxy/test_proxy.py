"""Device-range proxy and recall path tests through the host agent."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from model import defs, error_logs
from model.flit import Header
from model.regs import Registers
import proxy_cover
from proxy_env import Packet, ProxyEnv, TestbenchError, line_image, sector_int

DEVICE_BASE = 0x10_0000
PROXY_REQUESTS = 160


def device_lines(count, start=0):
    return [DEVICE_BASE + start + index for index in range(count)]


async def started(dut, phy_delay=4):
    env = ProxyEnv(dut)
    await env.start(phy_delay)
    return env


def random_requests(env, lines, count, write_share=0.4):
    rng = env.rng
    issued = []
    for _ in range(count):
        line = rng.choice(lines)
        choice = rng.random()
        if choice < write_share:
            issued.append(env.write(line, rng.choice((0xFF, 0x0F, 0xF0, rng.randrange(1, 256)))))
        elif choice < write_share + 0.15:
            issued.append(env.claim(line))
        else:
            issued.append(env.read(line))
    return issued


def mask_of(lines, region):
    return sum(1 << (line & 7) for line in lines if line >> 3 == region)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def proxy_random(dut):
    """MemRd, MemClaim and MemWr over 32 lines with recalls of their regions, writebacks and errors."""
    env = await started(dut)
    lines = device_lines(32)
    env.device.error_lines = {lines[3]: defs.ERR_SLVERR, lines[17]: defs.ERR_DECERR}
    env.home.recall_writeback_rate = 0.3
    for _ in range(20):
        random_requests(env, lines, 40)
        held = env.rng.choice(("req", "recall", "rsp", "dat", None))
        if held:
            env.fabric.hold[held] = True
        env.device.answer_delay = env.rng.choice(((1, 4), (4, 40), (20, 200)))
        for _ in range(3):
            await env.cycles(env.rng.randint(5, 40))
            region = env.rng.choice(lines) >> 3
            if len(env.device.recalls) < 30 and not any(r.region == region for r in env.device.recalls.values()):
                env.device.recall(region, env.rng.randrange(1, 256))
        await env.cycles(100)
        if held:
            env.fabric.hold[held] = False
    await env.settle()
    env.finish("proxy_random")


async def recall_behind_answer(env, kind, held_channel):
    """Use up the agent's credits of one fabric channel, then recall a line whose answer is stuck behind them."""
    line = DEVICE_BASE + 0x40 + (8 if kind == "claim" else 0)
    env.fabric.hold[held_channel] = True
    fillers = []
    while env.fabric.agent_credits[held_channel] > 0 or any(record.answered < 0 for record in fillers):
        if len(fillers) < 12:
            filler_line = DEVICE_BASE + 0x4000 + len(fillers)
            fillers.append(env.read(filler_line) if kind == "rd" else env.claim(filler_line))
        await env.cycles(20)
        if env.fabric.agent_credits[held_channel] == 0 and len(fillers) >= 12:
            break
    request = env.read(line) if kind == "rd" else env.claim(line)
    await env.wait_for(lambda: request.answer_flit >= 0, 2000, f"the device's answer to the {kind} on the link")
    recall = env.device.recall(line >> 3, 1 << (line & 7))
    await env.wait_for(lambda: recall.flit >= 0, 2000, "the Recall on the link")
    await env.cycles(200)
    if request.answered >= 0:
        raise TestbenchError(f"the {kind} answer reached the home with no {held_channel} credit")
    if env.home.recall_lines.get(line):
        raise TestbenchError(f"RecallLine of line {line:#x} sent while its {kind} answer could not reach the home")
    env.fabric.hold[held_channel] = False
    await env.settle()
    if not recall.acked:
        raise TestbenchError("no RecallAck")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def coherence_recall_overtakes_proxy_answer(dut):
    """Recall arriving while MemReadData (or MemClaimDone) waits for the home: the recall goes after it."""
    env = await started(dut)
    await recall_behind_answer(env, "rd", "dat")
    await recall_behind_answer(env, "claim", "rsp")
    env.finish("coherence_recall_overtakes_proxy_answer")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def recall_ack_after_write_done(dut):
    """A MemWr accepted before the line's RecallDone holds RecallAck until its MemWriteDone."""
    env = await started(dut)
    line = DEVICE_BASE + 0x83
    env.device.hold_writes = True
    write = env.write(line)
    await env.wait_for(lambda: write.accepted >= 0 and write.device_tag >= 0, 2000, "the MemWr accepted and sent")
    recall = env.device.recall(line >> 3, 1 << (line & 7))
    await env.wait_for(lambda: bool(env.home.recall_done.get(line)), 2000, "the home's RecallDone")
    await env.cycles(300)
    if recall.acked:
        raise TestbenchError("RecallAck before the MemWriteDone of a write accepted ahead of the RecallDone")
    env.device.hold_writes = False
    await env.settle()
    if not recall.acked:
        raise TestbenchError("no RecallAck after the MemWriteDone")
    env.finish("recall_ack_after_write_done")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def recall_races_proxy_write(dut):
    """Recalls of a region sent a few cycles before or after a MemWr of one of its lines."""
    env = await started(dut)
    env.home.recall_writeback_rate = 0.3
    for round_index in range(24):
        line = DEVICE_BASE + 0x200 + 8 * round_index + env.rng.randrange(8)
        offset = env.rng.randint(-6, 6)
        if offset < 0:
            env.device.recall(line >> 3, 0xFF)
            await env.cycles(-offset)
            env.write(line)
        else:
            env.write(line)
            await env.cycles(offset)
            env.device.recall(line >> 3, 0xFF)
        env.read(line)
        await env.cycles(env.rng.randint(0, 20))
    await env.settle()
    env.finish("recall_races_proxy_write")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def device_error_answers(dut):
    """SLVERR and DECERR from GPU memory: MemError for reads, MemWrRetired with the code for writes."""
    env = await started(dut)
    lines = device_lines(8, 0x300)
    env.device.error_lines = {lines[0]: defs.ERR_SLVERR, lines[1]: defs.ERR_DECERR, lines[2]: defs.ERR_SLVERR}
    for line in lines[:3]:
        env.read(line)
        env.write(line)
        env.claim(line)
    random_requests(env, lines, 60)
    await env.settle()
    env.finish("device_error_answers")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def credits_exhausted_each_channel(dut):
    """Each fabric credit class held back in turn, and every proxy tag in use with requests behind."""
    env = await started(dut)
    lines = device_lines(24, 0x400)
    for name in ("rsp", "dat", "recall"):
        env.fabric.hold[name] = True
        random_requests(env, lines, 40)
        for region in sorted({line >> 3 for line in lines})[:2]:
            if not any(r.region == region for r in env.device.recalls.values()):
                env.device.recall(region, 0xFF)
        await env.cycles(400)
        env.fabric.hold[name] = False
        await env.settle()

    # MemRd and MemClaim hold at most 112 of the 128 tags, so MemWr still finds one
    env.device.hold_reads = True
    reads = [env.read(DEVICE_BASE + 0x1000 + index) for index in range(PROXY_REQUESTS)]
    await env.cycles(800)
    forwarded = sum(1 for request in reads if request.device_tag >= 0)
    proxy_cover.event("tags_exhausted")
    if forwarded != 112:
        raise TestbenchError(f"{forwarded} reads forwarded with answers held, MemRd and MemClaim may hold 112 tags")
    writes = [env.write(DEVICE_BASE + 0x1800 + index) for index in range(16)]
    await env.cycles(300)
    if not all(write.device_tag >= 0 for write in writes):
        raise TestbenchError("a MemWr found no tag while 112 reads held theirs")
    env.device.hold_reads = False
    await env.settle()
    env.finish("credits_exhausted_each_channel")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def recall_with_client_mshrs_busy(dut):
    """Every client MSHR waits on the home with normal request credits gone: a Recall still gets through."""
    env = await started(dut)
    device_line = DEVICE_BASE + 0x500
    env.read(device_line)
    await env.settle()

    for tag in range(140):
        header = (defs.OP_READ_SECTORS | (0xFF << 8) | (tag << 16) | ((0x2000 + tag) << 32))
        env.sources["req"].queue.append(Packet(header))
    await env.wait_for(lambda: len(env.home.client_reads) >= 128, 5000, "128 client misses at the home")
    proxy_cover.event("client_mshrs_full")
    env.fabric.hold["req"] = True
    await env.cycles(100)
    recall = env.device.recall(device_line >> 3, 1 << (device_line & 7))
    await env.wait_for(lambda: recall.acked, 3000, "RecallAck while the client MSHRs are full")
    env.fabric.hold["req"] = False
    await env.cycles(50)
    for _ in range(400):
        env.home.answer_client_reads()
        if len(env.client_answers) >= 140:
            break
        await env.cycles(50)
    if len(env.client_answers) < 140:
        raise TestbenchError(f"{len(env.client_answers)} of 140 ReadSectors answered")
    for header, slots, _ in env.client_answers:
        if header.opcode != defs.OP_READ_DATA or len(slots) != 8:
            raise TestbenchError(f"ReadSectors answered with opcode {header.opcode:#x} and {len(slots)} sectors")
    env.finish("recall_with_client_mshrs_busy")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reset_host_loses_posted_write(dut):
    """A MemWr accepted but not yet at the device is lost in a host reset; GDDR keeps the old data."""
    env = await started(dut)
    line = DEVICE_BASE + 0x611
    before = env.device.read(line)
    env.sinks["wrt"].held = True
    write = env.write(line)
    await env.wait_for(lambda: write.accepted >= 0, 2000, "MemWrAccept")
    await env.cycles(30)
    env.reset_host(8)
    await env.wait_for(lambda: not env.dev_up, 200, "the device side sees the link go down")
    env.sinks["wrt"].held = False
    await env.wait_for(lambda: env.dev_up, 4000, "link up after the host reset")
    await env.wait_for(lambda: env.fabric.req_credits_returned >= 16, 200, "16 credits on s_fab_req after reset")
    await env.cycles(100)
    if env.device.read(line) != before:
        raise TestbenchError("the posted write lost in the host reset reached GPU memory")
    reread = env.read(line)
    await env.settle()
    if reread.data != before:
        raise TestbenchError("a read after the host reset did not return the old GDDR data")
    env.finish("reset_host_loses_posted_write")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reset_device_flush_done_order(dut):
    """Device reset: answers received before it reach the home first, and DeviceFlushDone waits for the flush
    and its MemWriteDone."""
    env = await started(dut)
    line = DEVICE_BASE + 0x722
    other = DEVICE_BASE + 0x7A5

    # Part one: MemReadData(D) sits in the host while the device is reset
    env.fabric.hold["dat"] = True
    read = env.read(line)
    await env.wait_for(lambda: read.answer_flit >= 0, 2000, "MemReadData(D) on the link")
    env.device.hold_answers = True
    unanswered = env.read(other)
    await env.wait_for(lambda: unanswered.device_tag >= 0, 2000, "the second MemRead at the device")
    await env.cycles(20)
    before = env.device.flush_done
    env.reset_device(8)
    await env.cycles(30)
    env.device.hold_answers = False
    env.fabric.hold["dat"] = False
    await env.wait_for(lambda: env.device.flush_done == before + 1, 8000, "DeviceFlushDone after the first reset")
    await env.settle()

    # Part two: a CPU holds D modified, and the flush writes it back through the proxy
    cpu_data = line_image(line, 99)
    env.home.dirty_lines[line] = cpu_data
    env.device.hold_writes = True
    before = env.device.flush_done
    env.reset_device(8)
    await env.wait_for(lambda: env.home.flushes_unanswered() > 0, 8000, "DevFlushReq")
    await env.cycles(300)
    if env.device.flush_done != before:
        raise TestbenchError("DeviceFlushDone before the flush's MemWriteDone")
    env.device.hold_writes = False
    await env.wait_for(lambda: env.device.flush_done == before + 1, 8000, "DeviceFlushDone after the second reset")
    if env.device.read(line) != cpu_data:
        raise TestbenchError("GPU memory does not hold the CPU's copy of D after DeviceFlushDone")
    await env.settle()
    env.finish("reset_device_flush_done_order")



async def use_up_dat_credits(env, base):
    """Hold the fabric's data credits and spend the agent's on reads, so the next answer waits in the proxy."""
    env.fabric.hold["dat"] = True
    fillers = []
    while env.fabric.agent_credits["dat"] > 0:
        fillers.append(env.read(base + len(fillers)))
        await env.wait_for(lambda: fillers[-1].answered >= 0, 2000, "a filler read answered")


async def reset_device_one_edge(env):
    """Reset the device as a reset held for one edge would show at the host.

    The device port is held in reset for two edges, so its own link checkers see an ordinary reset, and one of
    its two idle cycles is taken out of the lane to the host. The PHY delay is one lower for two cycles, in which
    the device sends nothing and then INIT flits, and the device in training ignores what the host sends."""
    dut = env.dut
    delay = int(dut.phy_delay.value)
    env.reset_device(3)
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.host_rx_valid.value):
            break
    await RisingEdge(dut.clk)
    dut.phy_delay.value = delay - 1
    await env.cycles(2)
    dut.phy_delay.value = delay


async def watch_answer_at_link_down(env, cycles):
    """Note the cycles in which the proxy takes a whole MemReadData while its link goes down."""
    tags = env.dut.u_host.u_proxy.u_tags
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if int(tags.link_down.value) and int(tags.answer_dat_valid.value):
            cycles.append(env.cycle)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def answer_taken_at_link_down(dut):
    """The device is reset right after its MemReadData leaves, so the proxy takes the answer's second beat in the
    cycle its link goes down, while the home holds its data credits. That answer counts as received, and a MemWr
    of the line 40 cycles later leaves at once. The reset is moved a cycle at a time until it lands there."""
    env = await started(dut, phy_delay=2)
    await env.wait_for(lambda: env.device.flush_done == 1, 8000, "DeviceFlushDone after power-on")
    coincident = []
    cocotb.start_soon(watch_answer_at_link_down(env, coincident))
    env.device.answer_delay = (2, 2)

    for offset in range(16):
        line = DEVICE_BASE + 0xA40 + offset
        await use_up_dat_credits(env, DEVICE_BASE + 0xB00 + 8 * offset)
        read = env.read(line)
        await env.wait_for(lambda: read.device_tag >= 0, 2000, "the MemRead at the device")
        await env.cycles(offset)
        before = env.device.flush_done
        await reset_device_one_edge(env)
        await env.wait_for(lambda: not env.dev_up, 200, "the link down after the device reset")
        await env.cycles(40)
        write = env.write(line, 0x0F)
        await env.wait_for(lambda: env.dev_up, 4000, "the link up after the device reset")
        await env.wait_for(lambda: write.device_tag >= 0, 500,
                           f"the MemWrite of line {line:#x} at the device, with the read's answer held in the proxy")
        env.fabric.hold["dat"] = False
        await env.wait_for(lambda: env.device.flush_done == before + 1, 8000, "DeviceFlushDone after the reset")
        await env.settle()
        if read.answered < 0 or write.retired < 0:
            raise TestbenchError(f"the MemRd or the MemWr of line {line:#x} has no answer")
        if coincident:
            break
    if not coincident:
        raise TestbenchError("case not reached: no MemReadData was taken in the link_down cycle")
    dut._log.info(f"answer taken at link_down with the reset {offset} cycles after the MemRead reached the device")
    env.finish("answer_taken_at_link_down")


async def reset_device_again(env, what):
    env.reset_device(8)
    await env.wait_for(lambda: not env.dev_up, 200, f"the link down at {what}")
    await env.wait_for(lambda: env.dev_up, 4000, f"the link up after {what}")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def device_resets_with_flushes_unanswered(dut):
    """Five device resets in a row, each once the DevFlushReq of the one before is at the home, with every
    DevFlushDone held: at most three DevFlushReq unanswered, and one DeviceFlushDone once all are answered."""
    env = await started(dut)
    home = env.home
    await env.wait_for(lambda: env.device.flush_done == 1, 8000, "DeviceFlushDone after power-on")
    home.hold_flush_done = True
    first = len(home.flush_reqs)
    before = env.device.flush_done
    wrong = []

    # Three resets, each with its DevFlushReq at the home
    for index in range(3):
        requests = len(home.flush_reqs)
        await reset_device_again(env, f"reset {index + 1}")
        await env.wait_for(lambda: len(home.flush_reqs) > requests, 8000, f"DevFlushReq after reset {index + 1}")
        await env.cycles(50)

    # The fourth DevFlushReq waits for an answer, and a fifth reset comes while it waits
    await reset_device_again(env, "reset 4")
    await env.cycles(2000)
    await reset_device_again(env, "reset 5")
    await env.cycles(1000)
    held_requests = len(home.flush_reqs) - first

    # Answers one at a time
    try:
        for _ in range(6):
            if not home.flushes_unanswered():
                break
            answers = len(home.flush_dones)
            home.release_flush_done()
            await env.wait_for(lambda: len(home.flush_dones) > answers, 2000, "the agent taking DevFlushDone")
            await env.cycles(400)
        if home.flushes_unanswered():
            wrong.append(f"{home.flushes_unanswered()} DevFlushReq still unanswered after six DevFlushDone")
        await env.wait_for(lambda: env.device.flush_done > before, 2000, "DeviceFlushDone after the last answer")
        await env.cycles(500)
    except TestbenchError as error:
        wrong.append(str(error))

    sent = len(home.flush_reqs) - first
    dut._log.info(f"{sent} DevFlushReq for five resets, {held_requests} before the first answer, at most "
                  f"{home.most_flushes_unanswered} unanswered, {env.device.flush_done - before} DeviceFlushDone")
    if home.most_flushes_unanswered > 3:
        wrong.append(f"{home.most_flushes_unanswered} DevFlushReq unanswered at once")
    if home.most_flushes_unanswered < 3:
        wrong.append(f"only {home.most_flushes_unanswered} DevFlushReq unanswered at once")
    if sent < 4:
        wrong.append(f"{sent} DevFlushReq for five resets, at least one after each of the first three and "
                     f"one after the last expected")
    if env.failure is None and env.device.flush_done - before != 1:
        wrong.append(f"{env.device.flush_done - before} DeviceFlushDone after the last answer")
    if wrong:
        raise TestbenchError("; ".join(wrong))
    home.hold_flush_done = False
    await env.settle()
    env.finish("device_resets_with_flushes_unanswered")


def region_lines(region, mask):
    return [(region << 3) | bit for bit in range(8) if (mask >> bit) & 1]


@cocotb.test(timeout_time=300, timeout_unit="us")
async def recall_tag_reused_after_device_reset(dut):
    """A device reset abandons a Recall whose RecallLines wait at the home. A Recall of another region that
    reuses its tag after bring-up waits for their RecallDone before its own RecallLines, and so does a Recall
    on a free tag queued right behind it on SNP. Each gets its RecallAck, and the reused tag only one."""
    env = await started(dut)
    home = env.home
    await env.wait_for(lambda: env.device.flush_done == 1, 8000, "DeviceFlushDone after power-on")
    tag, behind_tag = 7, 12
    old_region, old_mask = (DEVICE_BASE + 0x900) >> 3, 0x29
    new_region, new_mask = (DEVICE_BASE + 0x948) >> 3, 0x86
    behind_region, behind_mask = (DEVICE_BASE + 0x990) >> 3, 0x41
    old_lines = region_lines(old_region, old_mask)
    new_lines = region_lines(new_region, new_mask)
    behind_lines = region_lines(behind_region, behind_mask)

    # The home holds back the first Recall's RecallDones across the reset
    home.recall_delay = (700, 700)
    env.device.recall(old_region, old_mask, tag=tag)
    await env.wait_for(lambda: all(home.recall_lines.get(line) for line in old_lines), 2000,
                       "every RecallLine of the first Recall at the home")
    home.recall_delay = (2, 30)
    acks = env.device.acks
    await reset_device_again(env, "the device reset")
    reused = env.device.recall(new_region, new_mask, tag=tag)
    behind = env.device.recall(behind_region, behind_mask, tag=behind_tag)
    await env.wait_for(lambda: reused.flit >= 0 and behind.flit >= 0, 2000, "the second and third Recalls at the host")
    arrived = max(reused.flit_cycle, behind.flit_cycle)
    await env.wait_for(lambda: all(home.recall_done.get(line) for line in old_lines), 2000,
                       "the RecallDones of the abandoned Recall")
    old_done = max(home.recall_done[line][0] for line in old_lines)
    if arrived >= old_done:
        raise TestbenchError(f"case not reached: the second Recall of tag {tag} and the third on tag {behind_tag} "
                             f"were both at the host only at cycle {arrived}, after the last RecallDone of the "
                             f"abandoned one (cycle {old_done})")
    proxy_cover.event("recall_tag_reused")
    await env.settle()

    # RecallLines of both only after every RecallDone of the abandoned one, and one RecallAck each
    firsts = {}
    for name, lines in (("second", new_lines), ("third", behind_lines)):
        missing = [hex(line) for line in lines if not home.recall_lines.get(line)]
        if missing:
            raise TestbenchError(f"no RecallLine of lines {missing} of the {name} Recall")
        firsts[name] = min(home.recall_lines[line][0] for line in lines)
        if firsts[name] <= old_done:
            raise TestbenchError(f"RecallLine of the {name} Recall at cycle {firsts[name]}, before the last "
                                 f"RecallDone of the Recall abandoned on tag {tag} at cycle {old_done}")
    if not reused.acked or not behind.acked or env.device.acks != acks + 2:
        raise TestbenchError(f"{env.device.acks - acks} RecallAcks after the reset, expected exactly one each for "
                             f"the second and third Recalls (second acked {reused.acked}, third acked "
                             f"{behind.acked})")
    dut._log.info(f"second Recall of tag {tag} and third on tag {behind_tag} at the host by cycle {arrived}, "
                  f"abandoned RecallDones by cycle {old_done}, first RecallLines at cycles {firsts['second']} "
                  f"and {firsts['third']}")
    env.finish("recall_tag_reused_after_device_reset")

def write_sectors(env, tag, line, image):
    header = Header(defs.OP_WRITE_SECTORS, mask=defs.FULL_MASK, tag=tag, line=line).encode()
    env.sources["wrt"].queue.append(Packet(header, [sector_int(image, sector) for sector in range(8)]))


async def answer_client(env, count, opcode, limit=200):
    for _ in range(limit):
        env.home.answer_client_reads()
        if sum(1 for header, _, _ in env.client_answers if header.opcode == opcode) >= count:
            return
        await env.cycles(20)
    raise TestbenchError(f"fewer than {count} client answers {opcode:#x}")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def recall_races_client_writeback(dut):
    """GPU writes leave eight device lines dirty in one client set and a ninth evicts one, whose WriteBack
    cannot leave for want of credits; Recalls of the eight lines take their data from the cache and from the
    writeback buffer, and the WriteBack is stale when it reaches the home."""
    env = await started(dut)
    lines = [DEVICE_BASE + 0x800 + 64 * step for step in range(9)]
    images = [line_image(line, 50 + step) for step, line in enumerate(lines)]
    for step in range(8):
        write_sectors(env, step, lines[step], images[step])
    await answer_client(env, 8, defs.OP_WRITE_DONE)

    # Use up the normal request credits with misses the home holds
    env.fabric.hold["req"] = True
    for index in range(24):
        header = defs.OP_READ_SECTORS | (0xFF << 8) | ((100 + index) << 16) | ((0x3001 + 3 * index) << 32)
        env.sources["req"].queue.append(Packet(header))
    await env.cycles(300)
    if env.fabric.agent_credits["req"]:
        raise TestbenchError(f"the agent still holds {env.fabric.agent_credits['req']} request credits")
    write_sectors(env, 8, lines[8], images[8])
    await env.cycles(200)

    recalls = [env.device.recall(line >> 3, 1 << (line & 7)) for line in lines[:8]]
    await env.wait_for(lambda: all(recall.acked for recall in recalls), 6000, "RecallAck of the eight lines")
    for line, image in zip(lines[:8], images):
        if env.device.read(line) != image:
            raise TestbenchError(f"GPU memory does not hold the GPU's write of line {line:#x} after its RecallAck")

    env.fabric.hold["req"] = False
    await answer_client(env, 9, defs.OP_WRITE_DONE, 400)
    await answer_client(env, 24, defs.OP_READ_DATA, 400)
    await env.settle()
    if not env.home.stale_write_backs:
        raise TestbenchError("no WriteBack reached the home after its line was recalled from the writeback buffer")
    env.finish("recall_races_client_writeback")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def recall_writeback_behind_waiting_reads(dut):
    """112 MemRd wait at the device behind a recall and more wait at the home; the recall's dirty data must
    still reach the proxy as a MemWr, or the RecallAck that frees the reads never comes."""
    env = await started(dut)
    dirty_line = DEVICE_BASE + 0x2400
    env.home.dirty_lines[dirty_line] = line_image(dirty_line, 77)
    env.device.hold_reads = True
    reads = [env.read(DEVICE_BASE + 0x2000 + index) for index in range(PROXY_REQUESTS)]
    await env.wait_for(lambda: sum(1 for request in reads if request.device_tag >= 0) >= 112, 2000,
                       "112 MemRead at the device")
    await env.cycles(100)
    recall = env.device.recall(dirty_line >> 3, 1 << (dirty_line & 7))
    await env.wait_for(lambda: dirty_line in env.home.recall_lines, 2000, "RecallLine of the dirty line")
    for _ in range(4000):
        if recall.acked:
            break
        await env.cycles(1)
    else:
        waiting = [record for record in env.home.backlog if record.kind == "wr"]
        queued = sum(1 for beat in env.home.req_out if beat["op"] == defs.FAB_MEM_WR)
        raise TestbenchError(f"no RecallAck 4000 cycles after RecallLine: the recall's MemWr is "
                             f"{'queued at the home' if queued or waiting else 'past the home'} with "
                             f"{env.fabric.credits['req']} s_fab_req credits, "
                             f"{sum(1 for request in reads if request.device_tag >= 0)} reads at the device")
    if env.device.read(dirty_line) != line_image(dirty_line, 77):
        raise TestbenchError("the recalled dirty data is not in GPU memory at RecallAck")
    env.device.hold_reads = False
    await env.settle()
    env.finish("recall_writeback_behind_waiting_reads")


def host_apb(dut):
    return ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)


async def send_and_wait(env, channel, header, slots=()):
    packet = Packet(header, list(slots))
    env.sources[channel].queue.append(packet)
    await env.wait_for(lambda: packet not in env.sources[channel].queue, 2000, f"{channel.upper()} packet taken")
    await env.cycles(60)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def protocol_error_log(dut):
    """Each packet and fabric request the host agent must refuse logs its line or tag as the first protocol
    error, later ones only add to COUNT, and a write to CODE clears the log."""
    env = await started(dut)
    apb = host_apb(dut)
    high_line = (0x0F0F << 32) | 0x00C0FFEE
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "after bring-up")

    await send_and_wait(env, "snp", Header(defs.OP_READ_DATA, mask=0x01, tag=4, line=high_line).encode())
    await error_logs.check_log(apb, error_logs.PROTOCOL, defs.ERR_PROTOCOL, high_line, 0, "SNP that is not a Recall")
    await send_and_wait(env, "rsp", Header(defs.OP_MEM_CLAIM_DONE, tag=50, line=DEVICE_BASE).encode())
    await error_logs.check_log(apb, error_logs.PROTOCOL, defs.ERR_PROTOCOL, high_line, 1, "and a stray MemClaimDone")
    await error_logs.clear_log(apb, error_logs.PROTOCOL)
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "after the write to CODE")

    line = DEVICE_BASE + 0x40
    cases = (
        ("MemClaimDone with no MemClaim", "rsp", Header(defs.OP_MEM_CLAIM_DONE, tag=51, line=line).encode(), (), 51),
        ("MemReadData with no MemRead", "dat",
         Header(defs.OP_MEM_READ_DATA, mask=defs.FULL_MASK, tag=60, line=line).encode(), [0x77] * 8, 60),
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

    # a home request with an op the agent does not take
    bad_op = 0xE
    env.home.req_out.append(dict(op=bad_op, txn=0x7E, line=high_line + 3, mask=defs.FULL_MASK))
    await env.wait_for(lambda: not env.home.req_out, 2000, "home request taken")
    await env.cycles(60)
    try:
        await error_logs.check_log(apb, error_logs.PROTOCOL, defs.ERR_PROTOCOL, high_line + 3, 0,
                                   f"home request with op {bad_op:#x}")
    except AssertionError as error:
        wrong.append(str(error))
    await error_logs.clear_log(apb, error_logs.PROTOCOL)

    # regular traffic afterwards logs nothing
    random_requests(env, device_lines(16, 0x600), 40)
    await env.settle()
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "after regular traffic")
    if wrong:
        raise TestbenchError("; ".join(wrong))
    env.finish("protocol_error_log")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def memory_error_log(dut):
    """Error answers to proxy requests log the first one's code and line and count the rest."""
    env = await started(dut)
    apb = host_apb(dut)
    lines = device_lines(4, 0x700)
    env.device.error_lines = {lines[0]: defs.ERR_DECERR, lines[1]: defs.ERR_SLVERR}
    await error_logs.check_empty(apb, error_logs.MEMORY, "after bring-up")

    first = env.read(lines[0])
    await env.wait_for(lambda: first.answered >= 0, 4000, "MemError of the first read")
    await env.cycles(20)
    await error_logs.check_log(apb, error_logs.MEMORY, defs.ERR_DECERR, lines[0], 0, "one DECERR read")

    # one request at a time, so every error is in a cycle of its own
    later = 0
    for kind, line in (("rd", lines[1]), ("rd", lines[2]), ("claim", lines[3]), ("rd", lines[0])):
        issued = env.read(line) if kind == "rd" else env.claim(line)
        await env.wait_for(lambda: issued.answered >= 0, 4000, f"answer to line {line:#x}")
        later += int(line in env.device.error_lines)
    await env.cycles(20)
    await error_logs.check_log(apb, error_logs.MEMORY, defs.ERR_DECERR, lines[0], later, "four more requests")
    await error_logs.clear_log(apb, error_logs.MEMORY)
    await error_logs.check_empty(apb, error_logs.MEMORY, "after the write to CODE")
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "memory errors only")
    await env.settle()
    env.finish("memory_error_log")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def poison_error_log(dut):
    """Error Comps with POISON for client misses log the first miss's line, count the rest and CNT_POISON."""
    env = await started(dut)
    apb = host_apb(dut)
    await error_logs.check_empty(apb, error_logs.POISON, "after bring-up")
    poisoned = [(0x0003 << 32) | 0x4100 + index for index in range(3)]
    for index, line in enumerate(poisoned):
        header = Header(defs.OP_READ_SECTORS, mask=defs.FULL_MASK, tag=index, line=line).encode()
        env.sources["req"].queue.append(Packet(header))
        await env.wait_for(lambda: env.home.client_reads, 2000, f"client miss of line {line:#x} at the home")
        op, txn, seen_line, mask = env.home.client_reads.popleft()
        if seen_line != line:
            raise TestbenchError(f"client miss of line {seen_line:#x}, expected {line:#x}")
        env.home.rsp_out.append(dict(op=defs.FAB_COMP, txn=txn, state=0, mask=0, err=defs.ERR_POISON, line=line))
        await env.wait_for(lambda: len(env.client_answers) > index, 2000, f"ReadError for line {line:#x}")
        header = env.client_answers[index][0]
        if header.opcode != defs.OP_READ_ERROR or header.err != defs.ERR_POISON:
            raise TestbenchError(f"poisoned miss answered opcode {header.opcode:#x} err {header.err}, expected "
                                 f"ReadError with POISON")
        if index == 0:
            await env.cycles(20)
            await error_logs.check_log(apb, error_logs.POISON, defs.ERR_POISON, line, 0, "one poisoned miss")
    await env.cycles(20)
    await error_logs.check_log(apb, error_logs.POISON, defs.ERR_POISON, poisoned[0], 2, "three poisoned misses")
    count = int.from_bytes(await apb.read(error_logs.VALUES["REG_CNT_POISON"]), "little")
    if count != 3:
        raise TestbenchError(f"CNT_POISON {count}, expected 3")
    await error_logs.check_empty(apb, error_logs.PROTOCOL, "poisoned misses only")
    env.finish("poison_error_log")


HOST_COUNTERS = ("CNT_PROXY_READS", "CNT_PROXY_CLAIMS", "CNT_PROXY_WRITES", "CNT_RECALLS_RX", "CNT_RECALL_LINES",
                 "HOST_RECALLS_IN_FLIGHT")


async def check_counters(regs, expected, when):
    wrong = []
    for name in HOST_COUNTERS:
        value = await regs.read(name)
        if value != expected.get(name, 0):
            wrong.append(f"{name} {value} (expected {expected.get(name, 0)})")
    if wrong:
        raise TestbenchError(f"{when}: " + ", ".join(wrong))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def proxy_and_recall_counters(dut):
    """The host's proxy and recall counters equal the home requests and the Recalls and RecallLines, and
    HOST_RECALLS_IN_FLIGHT the Recalls still without RecallAck."""
    env = await started(dut)
    regs = Registers(ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk))
    await check_counters(regs, {}, "after bring-up")

    # Requests, then Recalls whose RecallDone the home holds back
    lines = device_lines(32, 0x200)
    issued = random_requests(env, lines, 60)
    await env.settle()
    env.home.recall_delay = (800, 900)
    recalls = [env.device.recall(region, env.rng.randrange(1, 256)) for region in sorted({line >> 3 for line in lines})]
    recall_lines = sum(bin(recall.mask).count("1") for recall in recalls)
    await env.wait_for(lambda: sum(len(cycles) for cycles in env.home.recall_lines.values()) == recall_lines, 3000,
                       "every RecallLine at the home")
    requests = {kind: sum(1 for record in issued if record.kind == kind) for kind in ("rd", "claim", "wr")}
    expected = {
        "CNT_PROXY_READS": requests["rd"],
        "CNT_PROXY_CLAIMS": requests["claim"],
        "CNT_PROXY_WRITES": requests["wr"],
        "CNT_RECALLS_RX": len(recalls),
        "CNT_RECALL_LINES": recall_lines,
        "HOST_RECALLS_IN_FLIGHT": len(recalls),
    }
    await check_counters(regs, expected, "with every Recall waiting for RecallDone")

    # Every recall done
    await env.settle()
    if not all(recall.acked for recall in recalls):
        raise TestbenchError("a Recall got no RecallAck")
    expected["HOST_RECALLS_IN_FLIGHT"] = 0
    await check_counters(regs, expected, "after every RecallAck")
    env.finish("proxy_and_recall_counters")



async def read_log(regs, log_class):
    code = regs.values["REG_LOG_BASE"] + regs.values["REG_LOG_STRIDE"] * log_class
    words = []
    for offset in (0x0, 0x4, 0x8, 0xC):
        value = await regs.apb.read(code + offset)
        words.append(int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value))
    return words


@cocotb.test(timeout_time=200, timeout_unit="us")
async def snoop_protocol_error_logged(dut):
    """Recall traffic logs no protocol error; an SNP other than Recall is logged once, with its line."""
    env = await started(dut)
    regs = Registers(ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk))
    protocol = regs.values.get("LOG_PROTOCOL", 0)
    protocol_bit = regs.field("IRQ_PROTOCOL_ERROR", 1 << 2)
    valid = regs.field("LOG_CODE_VALID", 1 << 31)

    # Good traffic with recalls
    lines = device_lines(16, 0x300)
    random_requests(env, lines, 30)
    await env.settle()
    for region in sorted({line >> 3 for line in lines}):
        env.device.recall(region, env.rng.randrange(1, 256))
    await env.settle()
    words = await read_log(regs, protocol)
    if any(words) or await regs.read("IRQ_STATUS") & protocol_bit:
        raise TestbenchError(f"protocol error logged in good traffic: CODE, ADDR_LO, ADDR_HI, COUNT {words}")

    # One SNP that is not a Recall
    line = 0x15_1234_5678
    env.sources["snp"].queue.append(Packet(Header(defs.OP_MEM_READ_DATA, tag=3, line=line).encode(), []))
    await env.wait_for(lambda: not env.sources["snp"].queue, 500, "the bad SNP taken")
    await env.cycles(100)
    words = await read_log(regs, protocol)
    expected = [valid | defs.ERR_PROTOCOL, line & 0xFFFF_FFFF, line >> 32, 0]
    if words != expected:
        raise TestbenchError(f"protocol log after one SNP other than Recall: {words}, expected {expected}")
    if not await regs.read("IRQ_STATUS") & protocol_bit:
        raise TestbenchError("IRQ_STATUS.PROTOCOL_ERROR clear after a protocol error")
    env.finish("snoop_protocol_error_logged")
