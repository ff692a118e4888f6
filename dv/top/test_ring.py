"""Maintenance ring at the loopback top: page flushes under GPU reads, drains, fences and ring errors."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from env import CPU_BASE_LINE, GPU_BASE_LINE, Loopback, scale
from ring import Ring, fence, filter_drain, page_flush, command, STATUS_RING_BUSY
from test_gpu_memory import FILTER_ENTRIES as FILTER_ENTRIES_RING, mixed_lines
from dv.model import defs, error_logs

TIMEOUT_US = 4000
RING_LINE = GPU_BASE_LINE + 0x8000
PAGE_LINES = {defs.CMD_SIZE_4K: 32, defs.CMD_SIZE_64K: 512}
ACCEPT_MARGIN = 4


class PageReads:
    """GPU reads of random sectors of one CPU page, kept in flight until stopped."""

    def __init__(self, env, page_line, size, lines_used=24, gap=3, in_flight=24):
        self.env = env
        span = PAGE_LINES[size]
        self.lines = [page_line + (i * span) // lines_used for i in range(lines_used)]
        self.gap = gap
        self.in_flight = in_flight
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        pending = []
        while self.running:
            pending = [event for event in pending if not event.is_set()]
            if len(pending) < self.in_flight:
                line = env.rng.choice(self.lines)
                sectors = env.rng.randint(1, 8)
                first = env.rng.randint(0, 8 - sectors)
                pending.append(env.read((line << defs.LINE_SHIFT) + 16 * first, sectors, 4))
            await env.wait_cycles(env.rng.randint(1, self.gap))

    def records(self):
        lines = set(self.lines)
        return [r for r in self.env.gpu.finished_reads if r.burst.line in lines]


class FlushStores:
    """CPU stores to the flushed page, started in the cycle the completion interrupt is seen."""

    def __init__(self, env, lines, count=16):
        self.env = env
        self.lines = lines
        self.count = count
        self.seen = None
        self.events = []

    def on_rise(self, cycle):
        if self.seen is not None:
            return
        self.seen = cycle
        env = self.env
        for _ in range(self.count):
            line = env.rng.choice(self.lines)
            cpu = env.rng.choice(env.home.cpus).name
            written = {env.rng.randrange(defs.LINE_BYTES): env.rng.getrandbits(8) for _ in range(4)}
            self.events.append(env.home.cpu_write(cpu, line, written))


def check_flush(env, reads, completion, page_line, size, started, accepted_before=None):
    """No read of the page accepted before completion returns after it, and the page was invalidated
    in the GPU L1s between the command's post and its completion.

    Completion is seen a few cycles late (the interrupt is registered, RING_DONE is polled), so only
    reads accepted before `accepted_before` are held to it; the held reads make later ones impossible.
    """
    accepted_before = completion - ACCEPT_MARGIN if accepted_before is None else accepted_before
    late = [r for r in reads.records() if r.cycle < accepted_before and r.done_cycle > completion]
    assert not late, (f"{len(late)} reads of the page accepted before completion (cycle {completion}) returned "
                      f"after it, the first accepted at cycle {late[0].cycle} and done at {late[0].done_cycle}")
    open_reads = [r for queue in env.gpu.reads.values() for r in queue
                  if r.burst.line in set(reads.lines) and r.cycle < accepted_before]
    assert not open_reads, f"{len(open_reads)} reads accepted before completion are still open"
    page_size = defs.INVAL_PAGE_4K if size == defs.CMD_SIZE_4K else defs.INVAL_PAGE_64K
    invalidations = [c for c, line, s in env.l1.page_invalidations
                     if line == page_line and s == page_size and started <= c <= completion]
    assert invalidations, f"no {PAGE_LINES[size]}-line invalidation of page {page_line:#x} before completion"


async def flush_one_page(env, ring, stores, page_line, size, settle=200):
    """Post a flush of a CPU page while GPU reads of it are in flight and wait for its interrupt."""
    reads = PageReads(env, page_line, size)
    stores.lines = reads.lines
    stores.seen = None
    await env.wait_cycles(settle)
    started = env.cycle
    index = ring.tail
    await ring.post(page_flush(page_line << defs.LINE_SHIFT, size))
    env.coverage.ring_command(defs.CMD_PAGE_FLUSH, True)
    await env.wait_until(lambda: stores.seen is not None, 15000, f"completion interrupt of flush {index}")
    completion = stores.seen
    await env.wait_cycles(200)
    reads.running = False
    await reads.task
    await env.wait_until(lambda: all(e.fired for e in stores.events), 40000, "CPU stores after the flush")
    await env.drain(limit=40000)
    check_flush(env, reads, completion, page_line, size, started)
    in_flight = [r for r in reads.records() if r.cycle < started and r.done_cycle > started]
    if in_flight:
        env.coverage.ring_event("reads_in_flight_at_flush")
    await ring.clear_irq()
    return completion


async def wait_trusted(env, limit=4000):
    """The engine fetches nothing until the filter is trusted, so wait for that first."""
    trusted = env.dev_regs.field("STATUS_FILTER_TRUSTED", 1 << 1)
    for _ in range(limit // 16):
        if await env.dev_regs.read("STATUS") & trusted:
            return
        await env.wait_cycles(16)
    raise AssertionError(f"STATUS.FILTER_TRUSTED still clear {limit} cycles after bring-up "
                         f"(DeviceFlushDone {'seen' if env.filter.trusted else 'not seen'} on the link)")


async def start_ring(env, log_size=3, watch=None):
    await wait_trusted(env)
    ring = Ring(env, RING_LINE, log_size)
    await ring.setup()
    cocotb.start_soon(ring.watch_irq(watch))
    return ring


async def reset_device_alone(env, cycles=12, now=False):
    """With `now` the caller is in the read-only phase after a falling edge, and the reset's first edge is
    the next rising one."""
    dut = env.dut
    if now:
        await Timer(1, "ps")
    else:
        await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 0
    env.gpu.device_reset()
    env.gpu.link_disrupted()
    await env.wait_cycles(cycles)
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 1
    await env.wait_link_up()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ring_after_device_reset(dut):
    """The device agent alone is reset once the link is up, so the filter becomes trusted at its
    DeviceFlushDone; then a page flush under reads, a FENCE, and a malformed command with RESTART."""
    env = Loopback(dut, ddr_latency=80)
    await env.start()
    await reset_device_alone(env)
    await wait_trusted(env, limit=20000)
    stores = FlushStores(env, [])
    ring = await start_ring(env, watch=stores.on_rise)
    await env.set_granule(1)
    page_line = CPU_BASE_LINE + 0x4800
    await flush_one_page(env, ring, stores, page_line, defs.CMD_SIZE_4K)
    env.coverage.flush(1, defs.CMD_SIZE_4K)
    await ring.post(fence(irq=False))
    await ring.wait_done(2)
    index = ring.tail
    await ring.post(command(7), fence(irq=False))
    await expect_stopped(env, ring, index, defs.RING_ERR_MALFORMED)
    await ring.store(index, fence(irq=False))
    await restart(env, ring)
    await ring.wait_done(index + 2)
    env.finish("ring_after_device_reset")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def page_flush_every_granule(dut):
    """A PAGE_FLUSH of a CPU page at each granule, 4 KB and 64 KB pages in turn, posted by CPU stores to
    the ring while GPU reads of the page are in flight; CPU stores to the page start at completion."""
    env = Loopback(dut, ddr_latency=80)
    await env.start()
    stores = FlushStores(env, [])
    ring = await start_ring(env, watch=stores.on_rise)
    for granule in range(4):
        for size in (defs.CMD_SIZE_4K, defs.CMD_SIZE_64K):
            await env.set_granule(granule)
            page_line = CPU_BASE_LINE + 0x4000 + 512 * (2 * granule + size)
            await flush_one_page(env, ring, stores, page_line, size)
            env.coverage.flush(granule, size)
    assert env.filter.freed_regions, "the ring's lines were never recalled from the CPU caches"
    env.coverage.ring_event("ring_line_recalled")
    env.coverage.ring_event("completion_irq")
    env.finish("page_flush_every_granule")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ring_wrap_and_full(dut):
    """A ring of four commands posted full (three), then in batches of one to three until the indices
    have wrapped five times; RING_DONE follows each batch and every command with IRQ raises it."""
    env = Loopback(dut)
    await env.start()
    ring = await start_ring(env, log_size=2)
    posted = 0
    await ring.post(fence(), fence(irq=False), fence())
    posted += 3
    env.coverage.ring_event("full_ring")
    await ring.wait_done(posted)
    assert await ring.regs.read("RING_HEAD") & 0xFFFF == posted % ring.size
    while posted < 20:
        batch = env.rng.randint(1, 3)
        await ring.post(*[fence(irq=env.rng.random() < 0.5) for _ in range(batch)])
        posted += batch
        await ring.wait_done(posted)
    env.coverage.ring_event("wrap_around")
    env.coverage.ring_command(defs.CMD_FENCE, True)
    env.coverage.ring_command(defs.CMD_FENCE, False)
    assert not await ring.regs.read("RING_CONTROL") & ring.stopped_bit
    env.finish("ring_wrap_and_full")


MALFORMED = [
    ("unknown opcode", command(7)),
    ("non-zero reserved bit", command(defs.CMD_FENCE, reserved=1 << 200)),
    ("page not aligned", page_flush((CPU_BASE_LINE << defs.LINE_SHIFT) + 0x800)),
    ("64 KB page not aligned", page_flush((CPU_BASE_LINE << defs.LINE_SHIFT) + 0x1000, size=defs.CMD_SIZE_64K)),
    ("drain range not aligned", filter_drain((GPU_BASE_LINE << defs.LINE_SHIFT) + 0x80,
                                             (GPU_BASE_LINE << defs.LINE_SHIFT) + 0x1000)),
    ("LIMIT not above ADDR", filter_drain((GPU_BASE_LINE << defs.LINE_SHIFT) + 0x1000,
                                          (GPU_BASE_LINE << defs.LINE_SHIFT) + 0x1000)),
]


async def expect_stopped(env, ring, index, cause):
    await env.wait_until(lambda: int(env.dut.dev_irq.value), 20000, f"ring error interrupt at command {index}")
    control = await ring.regs.read("RING_CONTROL")
    error = await ring.regs.read("RING_ERROR")
    status = await ring.regs.read("IRQ_STATUS")
    assert control & ring.stopped_bit, f"RING_CONTROL {control:#x}: not stopped at command {index}"
    expected = (1 << 31) | (cause << 16) | (index % ring.size)
    assert error == expected, f"RING_ERROR {error:#x}, expected {expected:#x}"
    assert status & ring.error_bit, f"IRQ_STATUS {status:#x} without RING_ERROR"
    assert await ring.done_index() == index % ring.size, "RING_DONE moved past the failed command"
    await error_logs.check_log(env.dev_apb, error_logs.RING, cause, index % ring.size, 0,
                               f"ring stopped at command {index}")
    await error_logs.clear_log(env.dev_apb, error_logs.RING)


async def restart(env, ring):
    await ring.clear_irq()
    await ring.regs.write("RING_CONTROL", ring.enable_bit | ring.restart_bit)
    env.coverage.ring_event("restart")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def malformed_commands(dut):
    """Each malformed command stops the ring at its index with cause 1, and once rewritten as a FENCE
    by a CPU store, RESTART runs it and the command behind it."""
    env = Loopback(dut)
    await env.start()
    ring = await start_ring(env, log_size=3)
    for name, data in MALFORMED:
        index = ring.tail
        await ring.post(data, fence(irq=False))
        await expect_stopped(env, ring, index, defs.RING_ERR_MALFORMED)
        dut._log.info(f"{name}: stopped at {index}")
        await ring.store(index, fence(irq=False))
        await restart(env, ring)
        await ring.wait_done(index + 2)
    env.coverage.ring_event("malformed")
    env.finish("malformed_commands")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fetch_error(dut):
    """An error response to a command fetch stops the ring with cause 2; RESTART fetches it again."""
    env = Loopback(dut)
    await env.start()
    ring = await start_ring(env, log_size=3)
    await ring.post(fence(irq=False))
    await ring.wait_done(1)
    index = ring.tail
    line = ring.slot_address(index) >> defs.LINE_SHIFT
    env.gddr.fetch_error_lines.add(line)
    await ring.post(fence(irq=False))
    await expect_stopped(env, ring, index, defs.RING_ERR_FETCH)
    env.gddr.fetch_error_lines.discard(line)
    await restart(env, ring)
    await ring.wait_done(index + 1)
    env.coverage.ring_event("fetch_error")
    env.finish("fetch_error")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def completion_interrupt(dut):
    """A command with IRQ sets IRQ_STATUS.RING_COMPLETE and raises irq until the bit is written one;
    a command without IRQ completes silently."""
    env = Loopback(dut)
    await env.start()
    ring = await start_ring(env, log_size=3)
    await ring.post(fence(irq=False))
    await ring.wait_done(1)
    await env.wait_cycles(20)
    status = await ring.regs.read("IRQ_STATUS")
    assert not status & ring.complete_bit and not int(dut.dev_irq.value), \
        f"completion without IRQ flag raised it (IRQ_STATUS {status:#x})"
    await ring.post(fence())
    await env.wait_until(lambda: int(dut.dev_irq.value), 20000, "completion interrupt")
    status = await ring.regs.read("IRQ_STATUS")
    assert status & ring.complete_bit, f"irq high with IRQ_STATUS {status:#x}"
    assert await ring.done_index() == 2
    await ring.clear_irq()
    await env.wait_cycles(2)
    assert not int(dut.dev_irq.value), "irq still high after RING_COMPLETE was cleared"
    await ring.regs.write("IRQ_ENABLE", 0)
    await ring.post(fence())
    await ring.wait_done(3)
    assert await ring.regs.read("IRQ_STATUS") & ring.complete_bit
    assert not int(dut.dev_irq.value), "irq high with RING_COMPLETE not enabled"
    env.coverage.ring_event("completion_irq")
    env.finish("completion_interrupt")


def region_range(lines):
    regions = sorted({line // defs.REGION_LINES for line in lines})
    return regions[0], regions[-1] + 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def filter_drain_under_traffic(dut):
    """FILTER_DRAIN of half the GPU memory the CPUs use, with the 64-entry filter kept full by CPU traffic
    to the other half: at completion no line of the range is covered, and none is held by a host cache."""
    env = Loopback(dut)
    await env.start()
    ring = await start_ring(env, log_size=3)
    lines = mixed_lines(env, regions=96)
    boundary = (lines[0] // defs.REGION_LINES + 48) * defs.REGION_LINES
    drained = [line for line in lines if line < boundary]
    kept = [line for line in lines if line >= boundary]
    env.home.start_cpus(drained + kept, operations=int(40 * scale()), store_lines=lines, think=20)
    await env.wait_until(env.sched.idle, 60000, "first CPU traffic")
    env.home.start_cpus(kept, operations=int(60 * scale()), store_lines=kept, think=20)
    first, end = region_range(drained)
    await ring.post(filter_drain(first * defs.REGION_LINES << defs.LINE_SHIFT,
                                 end * defs.REGION_LINES << defs.LINE_SHIFT))
    await ring.wait_done(1, limit=60000)
    drained_regions = {line // defs.REGION_LINES for line in drained}
    left = [region for region in drained_regions if env.filter.covered.get(region)]
    assert not left, f"{len(left)} drained regions still covered at completion, first {left[0]:#x}"
    held = [line for line in env.home.device_lines_held() if line in set(drained)]
    assert not held, f"{len(held)} drained lines still held by host caches, first {held[0]:#x}"
    valid = await env.dev_regs.read("FILTER_VALID")
    assert valid <= 64, f"FILTER_VALID {valid} above the 64 entries"
    await env.settle(limit=80000)
    env.filter.check_quiet()
    env.coverage.ring_command(defs.CMD_FILTER_DRAIN, True)
    env.coverage.ring_event("drain_under_traffic")
    env.finish("filter_drain_under_traffic")


class DrainWatch:
    """The drain's start and end at the filter's drain port, and the latency of every recall from the
    cycle its tracker is claimed to the cycle the filter releases it."""

    def __init__(self, env, first, end):
        self.env = env
        self.filter = env.dut.u_device.u_filter
        self.first = first
        self.end = end
        self.started = None
        self.done = None
        self.present = set()
        self.claims = {}
        self.latencies = []

    async def run(self):
        env = self.env
        port = self.filter
        recalls = port.u_recalls
        while self.done is None:
            await FallingEdge(env.dut.clk)
            await ReadOnly()
            cycle = env.cycle
            running = self.started is not None and cycle > self.started

            # Claims and releases at the recall table
            if int(recalls.release_valid.value):
                tracker = int(recalls.release_tracker.value)
                claimed = self.claims.pop(tracker, None)
                if running:
                    assert claimed is not None, \
                        f"cycle {cycle}: recall tracker {tracker} released with no claim seen"
                    self.latencies.append(cycle - claimed)
            if int(recalls.claim_valid.value):
                tracker = int(recalls.claim_tracker.value)
                assert tracker not in self.claims, f"cycle {cycle}: recall tracker {tracker} claimed twice"
                self.claims[tracker] = cycle

            # the engine also drains a ring line's region before it fetches the line, so the range is matched
            taken = int(port.s_drain_valid.value) and int(port.s_drain_ready.value)
            if taken and self.started is None and int(port.s_drain_first.value) == self.first \
                    and int(port.s_drain_limit.value) == self.end:
                self.started = cycle
                self.present = {region for region, lines in env.filter.covered.items()
                                if lines and self.first <= region < self.end}
            if running and int(port.m_drain_done.value):
                self.done = cycle

    def bound(self, sets):
        """The specification's drain length (Command ring): 4 + 17S + R(L + 34) + L.

        S is the sets walked, R the recalls released in the cycles after the drain was taken up to its
        done, and L the longest claim-to-release time among them."""
        walked = min(sets, self.end - self.first)
        latency = max(self.latencies, default=0)
        return DRAIN_SETUP + DRAIN_CYCLES_PER_SET * walked + len(self.latencies) * (latency + DRAIN_RECALL_SLACK) \
            + latency


DRAIN_SETUP = 4
DRAIN_CYCLES_PER_SET = 17
DRAIN_RECALL_SLACK = 34


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def drain_bound_under_inserting_reads(dut):
    """FILTER_DRAIN of 40 regions while four CPUs keep reading lines of those regions, so new entries of
    the range go in all through the walk. The drain completes within the specification's length, every
    region that held an entry at its start was recalled before completion, and a FENCE posted behind it
    completes."""
    env = Loopback(dut)
    await env.start()
    ring = await start_ring(env, log_size=3)
    lines = mixed_lines(env, regions=40)
    first, end = region_range(lines)

    # Recalls of the first traffic may complete during the drain, so claims are followed from here
    watch = DrainWatch(env, first, end)
    watcher = cocotb.start_soon(watch.run())
    env.home.start_cpus(lines, operations=int(30 * scale()), store_lines=lines[::3], think=10)
    await env.wait_until(env.sched.idle, 60000, "first CPU traffic")
    assert sum(1 for region, held in env.filter.covered.items() if held and first <= region < end) >= 32, \
        "the range holds too few filter entries before the drain"

    env.home.start_cpus(lines, operations=int(200 * scale()), think=4)
    await ring.post(filter_drain(first * defs.REGION_LINES << defs.LINE_SHIFT,
                                 end * defs.REGION_LINES << defs.LINE_SHIFT, irq=False), fence())
    await env.wait_until(lambda: watch.done is not None, 60000, "the drain's end at the filter")
    await watcher
    completed = await ring.wait_done(1, limit=20000, poll=4)
    fenced = await ring.wait_done(2, limit=20000)

    recalled = {region for cycle, region in env.filter.freed_regions if watch.started <= cycle <= watch.done}
    missed = sorted(watch.present - recalled)
    assert not missed, (f"{len(missed)} regions that held an entry at the drain's start were not recalled "
                        f"before its end, first {missed[0]:#x}")
    sets = FILTER_ENTRIES_RING // defs.FILTER_WAYS
    length = watch.done - watch.started
    bound = watch.bound(sets)
    dut._log.info(f"drain of [{first:#x}, {end:#x}), {end - first} regions of which {len(watch.present)} held "
                  f"entries, took {length} cycles, bound {bound} (S {min(sets, end - first)}, "
                  f"R {len(watch.latencies)}, L {max(watch.latencies, default=0)}); "
                  f"RING_DONE 1 at cycle {completed}, FENCE at {fenced}")
    assert length <= bound, f"the drain took {length} cycles, the bound is {bound}"
    assert env.cycle >= completed >= watch.done, "RING_DONE moved before the drain ended at the filter"
    await env.settle(limit=80000)
    env.filter.check_quiet()
    env.coverage.ring_command(defs.CMD_FILTER_DRAIN, False)
    env.coverage.ring_event("drain_under_traffic")
    env.finish("drain_bound_under_inserting_reads")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fence_after_flush_and_drain(dut):
    """PAGE_FLUSH, FILTER_DRAIN and FENCE posted together: RING_DONE only moves forward, one command at
    a time, and the FENCE completes after the flushed page's reads and the drained range are done."""
    env = Loopback(dut, ddr_latency=120)
    await env.start()
    ring = await start_ring(env, log_size=3)
    page_line = CPU_BASE_LINE + 0x6000
    reads = PageReads(env, page_line, defs.CMD_SIZE_4K)
    lines = env.gpu_lines(24, base=0x2000)
    env.home.start_cpus(lines, operations=int(20 * scale()), store_lines=lines, think=10)
    await env.wait_cycles(300)
    first, end = region_range(lines)
    started = env.cycle
    await ring.post(page_flush(page_line << defs.LINE_SHIFT, irq=False),
                    filter_drain(first * defs.REGION_LINES << defs.LINE_SHIFT,
                                 end * defs.REGION_LINES << defs.LINE_SHIFT, irq=False),
                    fence())
    # each poll's cycle is noted before the read, so the flush completed between the last poll that
    # saw RING_DONE at 0 and the first that saw it past 0
    seen = []
    before_flush = started
    for _ in range(4000):
        cycle = env.cycle
        done = await ring.done_index()
        if done == 0:
            before_flush = cycle
        if not seen or seen[-1][0] != done:
            seen.append((done, cycle))
        if done == 3:
            break
    steps = [value for value, _ in seen]
    assert steps == sorted(steps) and steps[-1] == 3, f"RING_DONE went {steps}"
    flush_done = next(cycle for value, cycle in seen if value >= 1)
    reads.running = False
    await reads.task
    await env.drain(limit=40000)
    check_flush(env, reads, flush_done, page_line, defs.CMD_SIZE_4K, started, accepted_before=before_flush)
    await env.settle(limit=60000)
    env.coverage.ring_command(defs.CMD_PAGE_FLUSH, False)
    env.coverage.ring_command(defs.CMD_FILTER_DRAIN, False)
    env.coverage.ring_event("fence_after_flush")
    env.finish("fence_after_flush_and_drain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_mid_flush(dut):
    """The device agent is reset while a flush waits on reads of its page. In the first cycle after the
    reset an AR, a lookup and an APB read of RING_CONTROL are offered; the ring comes up disabled with its
    pointers cleared, and once set up again it completes a flush after the filter is trusted."""
    env = Loopback(dut, ddr_latency=300)
    await env.start()
    ring = await start_ring(env, log_size=3)
    page_line = CPU_BASE_LINE + 0x7000
    reads = PageReads(env, page_line, defs.CMD_SIZE_4K, gap=2)
    await env.wait_cycles(200)
    await ring.post(page_flush(page_line << defs.LINE_SHIFT))
    await env.wait_until(lambda: env.filter.freed_regions, 20000, "recall of the ring line")
    busy = 0
    for _ in range(200):
        busy = await ring.regs.read("STATUS") & STATUS_RING_BUSY
        if busy:
            break
    assert busy, "the flush never started"
    reads.running = False
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 0
    env.gpu.device_reset()
    env.gpu.link_disrupted()
    env.coverage.ring_event("device_reset_mid_flush")
    await env.wait_cycles(12)
    queued = env.read(page_line << defs.LINE_SHIFT, 1, 4)
    env.l1.lookup_rate = 1.0
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 1
    await RisingEdge(dut.clk)
    value, error, waits = await env.apb_access("dev_apb", env.dev_regs.offset("RING_CONTROL"))
    env.coverage.event("access_first_cycle_after_device_reset")
    env.l1.lookup_rate = 0.05
    assert (value & ring.enable_bit, error, waits) == (0, 0, 0), \
        f"RING_CONTROL {value:#x} pslverr {error} after {waits} waits in the first cycle after reset"
    for name in ("RING_HEAD", "RING_DONE", "RING_TAIL"):
        assert await ring.regs.read(name) == 0, f"{name} not cleared by the device reset"
    await env.wait_link_up()
    await queued.wait()
    await env.drain(limit=40000)
    await ring.setup()
    reads = PageReads(env, page_line, defs.CMD_SIZE_4K)
    await env.wait_cycles(100)
    await ring.post(page_flush(page_line << defs.LINE_SHIFT, irq=False))
    await ring.wait_done(1, limit=60000)
    assert env.filter.trusted, "the flush completed before DeviceFlushDone reached the device"
    reads.running = False
    await reads.task
    await env.drain(limit=40000)
    env.finish("device_reset_mid_flush")


async def wait_stopped(env, ring, index, limit=20000, poll=16):
    for _ in range(limit // poll):
        if await ring.regs.read("RING_CONTROL") & ring.stopped_bit:
            return
        await env.wait_cycles(poll)
    raise AssertionError(f"ring not stopped at command {index} within {limit} cycles "
                         f"(RING_DONE {await ring.done_index()}; {env.summary()})")


async def check_ring_idle(ring, done, irq_bits, when):
    """RING_DONE, RING_HEAD, RING_ERROR and the two ring interrupt bits once the ring has gone idle."""
    head = await ring.regs.read("RING_HEAD") & 0xFFFF
    error = await ring.regs.read("RING_ERROR")
    status = await ring.regs.read("IRQ_STATUS") & (ring.complete_bit | ring.error_bit)
    control = await ring.regs.read("RING_CONTROL")
    got = (await ring.done_index(), head, error >> 31, status, control & ring.stopped_bit)
    expected = (done % ring.size, done % ring.size, 0, irq_bits, 0)
    assert got == expected, (f"{when}: RING_DONE, RING_HEAD, RING_ERROR valid, IRQ_STATUS ring bits and "
                             f"STOPPED are {got}, expected {expected}")


async def check_stop(env, ring, index, irq_bits, when):
    await wait_stopped(env, ring, index)
    await expect_stopped(env, ring, index, defs.RING_ERR_MALFORMED)
    status = await ring.regs.read("IRQ_STATUS") & (ring.complete_bit | ring.error_bit)
    assert status == irq_bits | ring.error_bit, \
        f"{when}: IRQ_STATUS ring bits {status:#x}, expected {irq_bits | ring.error_bit:#x}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ring_line_published_in_parts(dut):
    """The commands of one ring line are published at different times: one command alone, then the next
    two together, starting at an even index, at an odd index and across the wrap. Every slot first holds
    a malformed filler, so a command taken from an old copy of its line stops the ring at the wrong index."""
    env = Loopback(dut)
    await env.start()
    ring = await start_ring(env, log_size=3)
    filler = command(7)
    reserved_bit = command(defs.CMD_FENCE, reserved=1 << 100)
    complete = ring.complete_bit
    for index in range(ring.size):
        await ring.store(index, filler)

    # Command 0 alone, then 1 and 2
    await ring.post(fence(irq=True))
    await ring.wait_done(1)
    await check_ring_idle(ring, 1, complete, "command 0 alone")
    await ring.clear_irq()
    await ring.post(fence(irq=False), reserved_bit)
    await check_stop(env, ring, 2, 0, "commands 1 and 2")
    await ring.store(2, fence(irq=True))
    await restart(env, ring)
    await ring.wait_done(3)
    await check_ring_idle(ring, 3, complete, "command 2 after RESTART")
    await ring.clear_irq()

    # Command 3 alone, then 4 and 5
    await ring.post(fence(irq=False))
    await ring.wait_done(4)
    await check_ring_idle(ring, 4, 0, "command 3 alone")
    await ring.post(fence(irq=True), reserved_bit)
    await check_stop(env, ring, 5, complete, "commands 4 and 5")
    await ring.store(5, fence(irq=False))
    await restart(env, ring)
    await ring.wait_done(6)
    await check_ring_idle(ring, 6, 0, "command 5 after RESTART")

    # Command 6 alone, then 7 and 0 across the wrap, slot 0 still holding its old FENCE until rewritten
    await ring.post(fence(irq=False))
    await ring.wait_done(7)
    await check_ring_idle(ring, 7, 0, "command 6 alone")
    await ring.post(fence(irq=True), filler)
    await check_stop(env, ring, 0, complete, "commands 7 and 0")
    await ring.store(0, fence(irq=False))
    await restart(env, ring)
    await ring.wait_done(1)
    await check_ring_idle(ring, 1, 0, "command 0 after RESTART")

    env.coverage.ring_event("malformed")
    env.coverage.ring_event("wrap_around")
    env.finish("ring_line_published_in_parts")


# Resets around a command's completion or stop
SWEEP_EDGES_PAST_IRQ = 3
IRQ_QUIET_CYCLES = 32


async def irq_rise_after_fetch(env, ring, data, event_bit, limit=400):
    """Post one command with no reset, and count the edges from the one that takes its fetch beat up to
    the first that leaves irq high, which must be for `event_bit` alone."""
    dut = env.dut
    await ring.post(data)
    await ring.fetch_beat()
    assert not int(dut.dev_irq.value), "irq already high when the command's fetch beat was taken"
    for edges in range(1, limit):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.dev_irq.value):
            break
    else:
        raise AssertionError(f"irq not raised within {limit} cycles of the command's fetch beat")
    await RisingEdge(dut.clk)
    status = await ring.regs.read("IRQ_STATUS") & (ring.complete_bit | ring.error_bit)
    assert status == event_bit, f"IRQ_STATUS ring bits {status:#x} at the irq, expected {event_bit:#x}"
    return edges


async def reset_after_fetch(env, ring, data, offset, hold=12):
    """Post one command and reset the device agent alone, its first reset edge `offset` edges after the
    edge that takes the command's fetch beat. At offset 0 that edge itself is in reset, so the beat is
    lost. Returns whether irq was high in any cycle before the reset."""
    dut = env.dut
    await ring.post(data)
    await ring.fetch_beat()
    irq_before = False
    for _ in range(offset):
        await FallingEdge(dut.clk)
        await ReadOnly()
        irq_before = irq_before or bool(int(dut.dev_irq.value))
    await reset_device_alone(env, hold, now=True)
    return irq_before


async def check_ring_after_reset(env, ring, when):
    """The ring registers and both ring interrupt bits read zero after a device reset, and irq stays low
    once the ring bits are enabled. IRQ_STATUS is read before anything writes it."""
    dut = env.dut
    ring_bits = ring.complete_bit | ring.error_bit
    status = await ring.regs.read("IRQ_STATUS") & ring_bits
    assert status == 0, f"{when}: IRQ_STATUS ring bits {status:#x} after the reset, expected 0"
    names = ("RING_HEAD", "RING_DONE", "RING_CONTROL", "RING_ERROR")
    values = {name: await ring.regs.read(name) for name in names}
    nonzero = {name: hex(value) for name, value in values.items() if value}
    assert not nonzero, f"{when}: {nonzero} after the reset, expected 0"
    await error_logs.check_empty(env.dev_apb, error_logs.RING, when)

    await ring.regs.write("IRQ_ENABLE", ring_bits)
    for cycle in range(IRQ_QUIET_CYCLES):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.dev_irq.value), f"{when}: irq high {cycle} cycles after IRQ_ENABLE took the ring bits"
    await RisingEdge(dut.clk)


async def sweep_resets(env, data, stops, what):
    """Calibrate the edges from a command's fetch beat to its irq in a run without reset, then reset the
    device agent at every edge from the one that takes the beat to a few past the irq."""
    dut = env.dut
    await check_ring_after_reset(env, Ring(env, RING_LINE, 3), f"{what}, reset at the start of the test")
    ring = await start_ring(env, log_size=3)
    rise = await irq_rise_after_fetch(env, ring, data, ring.error_bit if stops else ring.complete_bit)
    await reset_device_alone(env)

    outcomes = []
    for offset in range(rise + SWEEP_EDGES_PAST_IRQ + 1):
        await wait_trusted(env, limit=20000)
        await ring.setup()
        irq_before = await reset_after_fetch(env, ring, data, offset)
        outcomes.append((offset, irq_before))
        await check_ring_after_reset(env, ring, f"{what}, reset {offset} edges after the fetch beat")

    dut._log.info(f"{what}: irq {rise} edges after the fetch beat; irq before the reset at offsets "
                  f"{[offset for offset, seen in outcomes if seen]} of 0 to {outcomes[-1][0]}")

    # Both sides of the event must have been reset into, or the sweep proves nothing
    assert any(seen for _, seen in outcomes), f"{what}: no reset of the sweep came after the irq"
    assert not all(seen for _, seen in outcomes), f"{what}: every reset of the sweep came after the irq"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_at_ring_completion(dut):
    """A FENCE with IRQ, and a device-agent reset whose first edge lands at each edge from the one that
    takes the FENCE's fetch beat to a few past its completion interrupt. After each reset RING_COMPLETE
    reads 0, irq stays low with the ring bits enabled, and RING_HEAD and RING_DONE read 0."""
    env = Loopback(dut)
    await env.start()
    await sweep_resets(env, fence(irq=True), False, "FENCE with IRQ")
    env.finish("reset_at_ring_completion")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_at_ring_error(dut):
    """The same sweep around a malformed command that stops the ring: after each reset RING_ERROR in
    IRQ_STATUS reads 0, irq stays low, and RING_ERROR, STOPPED and the ring error log read 0."""
    env = Loopback(dut)
    await env.start()
    await sweep_resets(env, command(7), True, "malformed command")
    env.finish("reset_at_ring_error")
