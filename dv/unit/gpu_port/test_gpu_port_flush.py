"""GPU port: page flushes against reads in flight, coalesced reads, follow-ups and held reads."""

from collections import defaultdict, deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from dv.model import defs
from dv.model.memory import CheckError

from gpu_port_cover import export
from gpu_port_env import GpuPortEnv, value
from gpu_port_traffic import CPU_BASE_LINE, line_address, random_read, sector_read

TIMEOUT_US = 400
PAGE_LINES = 4096 // defs.LINE_BYTES
BIG_PAGE_LINES = 65536 // defs.LINE_BYTES
PAGE = CPU_BASE_LINE + 0x1000
OTHER_PAGE = PAGE + 4 * BIG_PAGE_LINES
# Cycles the engine would spend on the L1 invalidation between drained and release
INVALIDATION_CYCLES = 12


class FlushMonitor:
    """Watches AR, R and the flush port, and checks the flush rules as they happen.

    A read of the page taken in or before the flush's transfer cycle must have
    its last R beat by the cycle m_flush_drained first rises. No read of the
    page may be taken after the transfer cycle until the release cycle has
    passed. Cycles are counted as sampled after each rising edge.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.reads = defaultdict(deque)
        self.page = None
        self.page_lines = 0
        self.flush_cycle = None
        self.drained_cycle = None
        self.release_cycle = None
        self.flushes = 0
        self.page_reads_flushed = 0
        self.page_reads_held = 0
        self.error = None
        cocotb.start_soon(self._run())

    def on_page(self, line):
        return self.page is not None and self.page <= line < self.page + self.page_lines

    def check(self):
        if self.error is not None:
            raise self.error

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if not value(dut.rst_n):
                self.reads.clear()
                continue
            try:
                self._sample()
            except CheckError as error:
                if self.error is None:
                    self.error = error
                    dut._log.error(str(error))

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        if value(dut.s_axi_arvalid) and value(dut.s_axi_arready):
            line = value(dut.s_axi_araddr) >> defs.LINE_SHIFT
            record = {"line": line, "taken": cycle, "done": None}
            self.reads[value(dut.s_axi_arid)].append(record)
            if self.flush_cycle is not None and self.release_cycle is None and self.on_page(line):
                raise CheckError(f"cycle {cycle}: read of line {line:#x} taken during the flush of page "
                                 f"{self.page:#x} (flush taken in cycle {self.flush_cycle})")
        if value(dut.s_axi_rvalid) and value(dut.s_axi_rready) and value(dut.s_axi_rlast):
            arid = value(dut.s_axi_rid)
            if not self.reads[arid]:
                raise CheckError(f"cycle {cycle}: last R beat on ID {arid} with no read outstanding")
            self.reads[arid].popleft()["done"] = cycle
        if value(dut.s_flush_valid) and value(dut.s_flush_ready):
            self.flush_cycle = cycle
            self.drained_cycle = None
            self.release_cycle = None
            self.flushes += 1
        if self.flush_cycle is not None and self.release_cycle is None and self.drained_cycle is None \
                and value(dut.m_flush_drained):
            self.drained_cycle = cycle
            self._check_drained()
        if value(dut.s_flush_release) and self.flush_cycle is not None and self.release_cycle is None:
            if self.drained_cycle is None:
                raise CheckError(f"cycle {cycle}: testbench released the flush before it drained")
            self.release_cycle = cycle

    def _check_drained(self):
        for arid, records in self.reads.items():
            for record in records:
                if record["taken"] <= self.flush_cycle and self.on_page(record["line"]):
                    raise CheckError(
                        f"cycle {self.cycle}: m_flush_drained while the read of line {record['line']:#x} on ID "
                        f"{arid}, taken in cycle {record['taken']} before the flush in cycle "
                        f"{self.flush_cycle}, still has data to deliver")
        self.page_reads_flushed += sum(1 for records in self.reads.values() for record in records
                                       if self.on_page(record["line"]))

    def outstanding_on_page(self):
        return sum(1 for records in self.reads.values() for record in records if self.on_page(record["line"]))


async def start_flush(env, monitor, page, big=False):
    """Offer a flush of `page` until it is taken. Returns with the transfer done."""
    dut = env.dut
    monitor.page = page
    monitor.page_lines = BIG_PAGE_LINES if big else PAGE_LINES
    await RisingEdge(dut.clk)
    dut.s_flush_line.value = page
    dut.s_flush_size.value = int(big)
    dut.s_flush_valid.value = 1
    for _ in range(100):
        await ReadOnly()
        taken = value(dut.s_flush_ready)
        await RisingEdge(dut.clk)
        if taken:
            dut.s_flush_valid.value = 0
            return
    raise CheckError("flush not taken within 100 cycles")


async def finish_flush(env, monitor, limit=4000):
    """Wait for m_flush_drained, then for the invalidation's time, then pulse the release."""
    dut = env.dut
    await env.wait_for(lambda: monitor.drained_cycle is not None, limit, "m_flush_drained")
    monitor.check()
    await env.wait_cycles(INVALIDATION_CYCLES)
    if not value(dut.m_flush_drained):
        raise CheckError(f"cycle {monitor.cycle}: m_flush_drained fell before the release")
    dut.s_flush_release.value = 1
    await RisingEdge(dut.clk)
    dut.s_flush_release.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    if value(dut.m_flush_drained):
        raise CheckError(f"cycle {monitor.cycle}: m_flush_drained still high after the release")
    await RisingEdge(dut.clk)
    monitor.check()


def store_lines(env, lines):
    """A CPU store rewrites each line in the host's memory."""
    rng = env.rng
    for line in lines:
        written = {offset: rng.getrandbits(8) for offset in range(defs.LINE_BYTES)}
        env.host.cpu_store(line, written)
        env.memory.store(line, written)


async def new_data_after_release(env, lines, issued, ids=range(8)):
    """Reads of the stored lines after the release; the model wants the data of the store."""
    for line in lines:
        address, length, burst, size = random_read(env.rng, line)
        env.read(address, length, env.rng.choice(ids), burst, size)
        issued += 1
    return issued


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flush_reads_in_flight(dut):
    """Reads of the page wait on the link with old data when the flush starts: drained waits for all of them."""
    env = GpuPortEnv(dut)
    monitor = FlushMonitor(dut)
    await env.start()
    rng = env.rng
    env.host.answer_at_request = True
    env.host.hold_all = True
    issued = 0
    page_lines = [PAGE + rng.randrange(PAGE_LINES) for _ in range(12)]
    for line in page_lines + [OTHER_PAGE + i for i in range(4)]:
        address, length, burst, size = random_read(rng, line)
        env.read(address, length, rng.randrange(16), burst, size)
        issued += 1
    await env.wait_for(lambda: env.ar_accepted >= issued and env.host.held, 500, "reads on the link")
    await env.wait_cycles(20)
    store_lines(env, set(page_lines))

    await start_flush(env, monitor, PAGE)
    await env.wait_cycles(60)
    if value(dut.m_flush_drained):
        raise CheckError("m_flush_drained with every read of the page still waiting on the link")
    env.host.hold_all = False
    env.host.release(env.cycle)
    await finish_flush(env, monitor)
    if monitor.page_reads_flushed:
        raise CheckError(f"{monitor.page_reads_flushed} reads of the page outstanding at drained")

    issued = await new_data_after_release(env, sorted(set(page_lines)), issued)
    await env.drain(issued, 0)
    export("flush_reads_in_flight")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flush_coalesced_read(dut):
    """A flush meets an MSHR with several waiters and a follow-up outstanding, while reads of the page
    are still streaming into the intake."""
    env = GpuPortEnv(dut)
    monitor = FlushMonitor(dut)
    await env.start()
    rng = env.rng
    env.host.answer_at_request = True
    env.host.hold_all = True
    line = PAGE + 7
    issued = 0

    # Sector 0 goes out, three more reads join it, and sector 1 becomes a follow-up
    address, length, burst, size = sector_read(line, 0)
    env.read(address, length, 1, burst, size)
    issued += 1
    await env.wait_for(lambda: env.host.held, 200, "first request on the link")
    for arid in (2, 3, 4):
        address, length, burst, size = sector_read(line, 0)
        env.read(address, length, arid, burst, size)
        issued += 1
    address, length, burst, size = sector_read(line, 1)
    env.read(address, length, 5, burst, size)
    issued += 1
    await env.wait_for(lambda: len(env.host.held) >= 2 and env.ar_accepted >= issued, 200, "follow-up on the link")
    store_lines(env, [line])

    # More reads of the page are offered every cycle as the flush is taken
    for index in range(24):
        address, length, burst, size = random_read(rng, PAGE + (index % 9))
        env.read(address, length, 8 + index % 6, burst, size)
        issued += 1
    await env.wait_cycles(rng.randint(2, 6))
    await start_flush(env, monitor, PAGE)
    await env.wait_cycles(40)
    if value(dut.m_flush_drained):
        raise CheckError("m_flush_drained with the coalesced read's answers held")

    # Answer the first request, then the follow-up later
    env.host.hold_all = False
    first = min(request.cycle for request in env.host.held)
    env.host.release(env.cycle, lambda request: request.cycle == first)
    await env.wait_cycles(80)
    if value(dut.m_flush_drained) and env.host.held:
        raise CheckError("m_flush_drained with the follow-up still unanswered")
    env.host.release(env.cycle)
    await finish_flush(env, monitor)

    await env.drain(issued, 0)
    issued = await new_data_after_release(env, [line], issued)
    await env.drain(issued, 0)
    export("flush_coalesced_read")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flush_reads_in_intake(dut):
    """A single read of the page is taken a few cycles before, with, or after the flush, so that it is
    still in the intake stages or held at AR. Drained must wait for it unless it was held."""
    env = GpuPortEnv(dut)
    monitor = FlushMonitor(dut)
    await env.start()
    env.host.hold_all = True
    issued = 0
    for offset in range(8):
        line = PAGE + offset
        address, length, burst, size = sector_read(line, offset % 8)
        env.read(address, length, offset, burst, size)
        issued += 1
        if offset:
            await env.wait_cycles(offset)
        await start_flush(env, monitor, PAGE)
        await env.wait_cycles(40)
        env.host.hold_all = False
        env.host.release(env.cycle)
        await finish_flush(env, monitor)
        env.host.hold_all = True
        await env.wait_for(lambda: env.ar_accepted >= issued, 200, "read taken")
        await env.wait_cycles(20)
        env.host.release(env.cycle)
    env.host.hold_all = False
    env.host.release(env.cycle)
    await env.drain(issued, 0)
    export("flush_reads_in_intake")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flush_meets_followup(dut):
    """A flush meets an MSHR whose follow-up has not been sent yet: the MSHR is closed but the follow-up
    still goes out, and drained waits for its answer."""
    env = GpuPortEnv(dut)
    monitor = FlushMonitor(dut)
    await env.start()
    env.host.hold_all = True
    line = PAGE + 3
    issued = 0
    address, length, burst, size = sector_read(line, 0, 2)
    env.read(address, length, 1, burst, size)
    issued += 1
    await env.wait_for(lambda: env.host.held, 200, "first request on the link")

    # REQ is stopped, so the follow-up for sectors 4 and 5 stays pending
    env.req_ready_rate = 0.0
    address, length, burst, size = sector_read(line, 4, 2)
    env.read(address, length, 2, burst, size)
    issued += 1
    await env.wait_for(lambda: env.ar_accepted >= issued, 200, "follow-up read taken")
    await env.wait_cycles(10)
    await start_flush(env, monitor, PAGE)
    await env.wait_cycles(30)
    if value(dut.m_flush_drained):
        raise CheckError("m_flush_drained with a follow-up still pending")

    env.req_ready_rate = 1.0
    await env.wait_for(lambda: len(env.host.held) >= 2, 200, "follow-up on the link")
    env.host.hold_all = False
    env.host.release(env.cycle)
    await finish_flush(env, monitor)
    await env.drain(issued, 0)
    export("flush_meets_followup")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flush_holds_new_reads(dut):
    """During a flush a read of the page waits at AR, and so do the reads behind it; reads of other pages
    offered ahead of it go on. After the release it sees the CPU store made during the flush."""
    env = GpuPortEnv(dut)
    monitor = FlushMonitor(dut)
    await env.start()
    rng = env.rng
    issued = 0
    await start_flush(env, monitor, PAGE)

    # Other pages go through while the page is flushed
    for index in range(8):
        address, length, burst, size = random_read(rng, OTHER_PAGE + index)
        env.read(address, length, index, burst, size)
        issued += 1
    await env.wait_for(lambda: env.ar_accepted >= issued, 200, "reads of another page taken")
    await env.wait_for(lambda: monitor.drained_cycle is not None, 100, "m_flush_drained with no read of the page")

    # A read of the page, then reads of another page behind it
    held_line = PAGE + PAGE_LINES - 1
    store_lines(env, [held_line])
    address, length, burst, size = random_read(rng, held_line)
    env.read(address, length, 3, burst, size)
    for index in range(4):
        address, length, burst, size = random_read(rng, OTHER_PAGE + index)
        env.read(address, length, 9, burst, size)
    before = env.ar_accepted
    await env.wait_cycles(50)
    if env.ar_accepted != before:
        raise CheckError(f"{env.ar_accepted - before} reads taken while a read of the flushed page waited at AR")
    issued += 5

    await finish_flush(env, monitor)
    await env.drain(issued, 0)

    # A second flush of the same page right after the first one
    await start_flush(env, monitor, PAGE)
    await finish_flush(env, monitor)
    if monitor.flushes != 2:
        raise CheckError(f"{monitor.flushes} flushes taken for 2 offered")
    export("flush_holds_new_reads")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flush_big_page(dut):
    """A 64 KB flush under random reads and writes of the page and its neighbours: writes are not held,
    reads of the page taken before the flush drain, and reads after the release see the CPU stores."""
    env = GpuPortEnv(dut)
    monitor = FlushMonitor(dut)
    await env.start()
    rng = env.rng
    env.host.answer_at_request = True
    env.host.delay = (10, 150)
    big_page = CPU_BASE_LINE + 2 * BIG_PAGE_LINES
    page_lines = [big_page + rng.randrange(BIG_PAGE_LINES) for _ in range(16)]
    neighbour_lines = [big_page - 1, big_page + BIG_PAGE_LINES]
    lines = page_lines + neighbour_lines
    reads = writes = 0
    flushed = False

    for step in range(400):
        line = rng.choice(lines)
        if rng.random() < 0.15:
            address = line_address(line) + rng.randrange(0, defs.LINE_BYTES, 16)
            env.write(address, bytes(rng.getrandbits(8) for _ in range(16)), rng.randrange(4), size=4)
            writes += 1
        else:
            address, length, burst, size = random_read(rng, line)
            env.read(address, length, rng.randrange(32), burst, size)
            reads += 1
        if rng.random() < 0.3:
            await env.wait_cycles(rng.randint(1, 4))
        if step == 150:
            await start_flush(env, monitor, big_page, big=True)
            store_lines(env, set(page_lines))
            flushed = True
        if flushed and step == 300:
            await finish_flush(env, monitor)
            flushed = False
    if flushed:
        await finish_flush(env, monitor)
    await env.drain(reads, writes)
    if monitor.flushes != 1:
        raise CheckError(f"{monitor.flushes} flushes taken")
    export("flush_big_page")
