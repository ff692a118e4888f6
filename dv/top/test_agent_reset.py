"""One agent reset alone in the middle of every use case, with an access on every port right after."""

import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env import CPU_BASE_LINE, Loopback, scale, test_seed
from ring import Ring, page_flush
from test_corners import cpu_flush, cpu_read, cpu_write, gpu_op_done, random_bytes, start
from test_gpu_memory import gpu_traffic, mixed_lines
from test_reads import random_read
from test_reset import packet_on_tap, reads_after_bring_up, reset_agent as hold_reset
from test_ring import RING_LINE, PageReads, wait_trusted
from dv.model import defs
from dv.model.flit import Flit, Header, crc_good

TIMEOUT_US = 4000
RESET_CYCLES = 12


async def cpu_memory_traffic(env, lines, count):
    """Use cases 1 and 3: GPU reads and masked writes of CPU memory."""
    rng = env.rng
    for _ in range(count):
        random_read(env, rng, lines)
        if rng.random() < 0.2:
            line = rng.choice(lines)
            env.write((line << defs.LINE_SHIFT) + rng.randrange(96), bytes(rng.getrandbits(8) for _ in range(8)))
        await env.wait_cycles(rng.randint(1, 6))


async def all_use_cases(env, ring):
    """Traffic of use cases 1 to 4 at once; returns the tasks and the GPU-memory lines."""
    gpu_lines = mixed_lines(env, regions=100)
    cpu_lines = env.cpu_lines(32, base=0x2400)
    env.home.start_cpus(gpu_lines + cpu_lines, operations=int(60 * scale()), store_lines=gpu_lines + cpu_lines[:8],
                        think=30, skip_gpu_writes=True)
    tasks = [cocotb.start_soon(gpu_traffic(env, gpu_lines, int(300 * scale()))),
             cocotb.start_soon(cpu_memory_traffic(env, cpu_lines, int(150 * scale())))]
    page_line = CPU_BASE_LINE + 0x3000
    reads = PageReads(env, page_line, defs.CMD_SIZE_4K, gap=8)
    await env.wait_cycles(200)
    await ring.post(page_flush(page_line << defs.LINE_SHIFT, irq=False))
    return tasks, reads, gpu_lines


async def reset_agent(env, name, hold=RESET_CYCLES):
    """Hold one agent in reset, then offer an access on each of its ports in its first cycle out of it."""
    dut = env.dut
    await FallingEdge(dut.clk)
    getattr(dut, f"{name}_rst_n").value = 0
    if name == "dev":
        env.gpu.device_reset()
    env.gpu.link_disrupted()
    env.coverage.event("device_reset_in_traffic" if name == "dev" else "host_reset_in_traffic")
    await env.wait_cycles(hold)
    line = env.cpu_lines(1, base=0x2500)[0]
    queued = [env.read(line << defs.LINE_SHIFT, 1, 4),
              env.write((line + 1) << defs.LINE_SHIFT, bytes(env.rng.getrandbits(8) for _ in range(16)))]
    env.l1.lookup_rate = 1.0
    await FallingEdge(dut.clk)
    getattr(dut, f"{name}_rst_n").value = 1
    await RisingEdge(dut.clk)
    prefix = "dev_apb" if name == "dev" else "host_apb"
    value, error, waits = await env.apb_access(prefix, defs.REG_ID)
    expected = defs.ID_DEVICE if name == "dev" else defs.ID_HOST
    assert (value, error, waits) == (expected, 0, 0), \
        f"APB read of ID in the first cycle after the {name} reset: {value:#x} pslverr {error}, {waits} waits"
    env.coverage.event("access_first_cycle_after_device_reset" if name == "dev"
                       else "access_first_cycle_after_host_reset")
    await env.wait_cycles(16)
    env.l1.lookup_rate = 0.05
    await env.wait_link_up()
    return queued


async def finish_use_cases(env, tasks, reads, ring, limit=120000):
    for task in tasks:
        await task
    reads.running = False
    await reads.task
    await env.drain(limit=limit)
    await env.settle(limit=limit)
    env.filter.check_quiet()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_in_all_use_cases(dut):
    """The device agent is reset under traffic of use cases 1 to 4. Lookups answer host-held until
    DeviceFlushDone, which comes only after every pre-reset host copy of GPU memory is flushed and its
    writes are done; the ring comes back disabled, and traffic after bring-up succeeds."""
    env = await start(dut)
    await wait_trusted(env)
    ring = Ring(env, RING_LINE, 3)
    await ring.setup()
    tasks, reads, _ = await all_use_cases(env, ring)
    await env.wait_cycles(400)
    await reset_agent(env, "dev")
    await env.wait_until(lambda: env.filter.trusted, 60000, "DeviceFlushDone after the device reset")
    assert env.home.flushes_done, "the home never flushed the host caches"
    assert await ring.regs.read("RING_CONTROL") & ring.enable_bit == 0, "ring enabled after the device reset"
    await finish_use_cases(env, tasks, reads, ring)
    before = env.failed_reads()
    for _ in range(int(40 * scale())):
        random_read(env, env.rng, env.cpu_lines(32, base=0x2400))
    await env.drain()
    assert env.failed_reads() == before, "SLVERR after the link came back up"
    env.finish("device_reset_in_all_use_cases")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_reset_in_all_use_cases(dut):
    """The host agent is reset under traffic of use cases 1 to 4. GPU transactions on the link fail, the
    device keeps its filter and sends its recalls again, lines with lost posted writes are poisoned at the
    home, the running flush still completes, and traffic after bring-up succeeds."""
    env = await start(dut)
    await wait_trusted(env)
    ring = Ring(env, RING_LINE, 3)
    await ring.setup()
    tasks, reads, _ = await all_use_cases(env, ring)
    await env.wait_until(lambda: env.filter.recalls, 20000, "a recall in flight")
    await reset_agent(env, "host")
    await env.wait_cycles(50)
    await finish_use_cases(env, tasks, reads, ring)
    await ring.wait_done(1, limit=60000)
    env.coverage.ring_event("host_reset_mid_flush")
    dut._log.info(f"after the host reset: {env.summary()}")
    env.finish("host_reset_in_all_use_cases")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_device_flush_done_order(dut):
    """A CPU holds D Modified and the device agent is reset; the flush writes D back through the proxy,
    DeviceFlushDone arrives only after its MemWriteDone, and a GPU read of D from GDDR then returns the
    CPU data. A second round resets the device just after MemReadData(D) reaches the host agent."""
    env = await start(dut)
    line = env.gpu_lines(1, base=0x3000)[0]
    await cpu_write(env, "cpu1", line, random_bytes(env, 32, 32))
    await reset_agent(env, "dev")
    await env.wait_until(lambda: env.filter.trusted, 60000, "DeviceFlushDone")
    assert not env.filter.writes_open_at_flush_done, \
        f"DeviceFlushDone reached the device with MemWrites {env.filter.writes_open_at_flush_done} open"
    assert line not in env.home.device_lines_held(), "the flush left D in a CPU cache"
    await env.drain()
    await gpu_op_done(env, env.l1.read(line), "GPU read of D")
    answers = env.filter.answers
    result = []
    loading = env.home.cpu_read("cpu2", line + 1, result)
    await env.wait_until(lambda: env.filter.answers > answers, 30000, "MemReadData of the second line")
    await reset_agent(env, "dev", hold=2)
    await env.wait_until(lambda: env.filter.trusted and loading.fired, 60000, "DeviceFlushDone and the load")
    assert line + 1 not in env.home.device_lines_held(), "the flush missed a line granted before the reset"
    await env.settle()
    env.filter.check_quiet()
    env.finish("reset_device_flush_done_order")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flush_done_with_client_misses(dut):
    """GPU reads through the link of eight host-held GPU-memory lines miss in the client, and the home's
    RdShared waits on MemRd at a 600-cycle GDDR when the device agent is reset. The flush after bring-up
    runs while those client misses are still open, DeviceFlushDone reaches the device, and the filter
    covers every line the client holds from then on."""
    env = await start(dut, gddr_latency=600, watchdog_cycles=12000)
    cpus = [cpu.name for cpu in env.home.cpus]
    lines = env.gpu_lines(8, base=0x3800)
    for index, line in enumerate(lines):
        await cpu_read(env, cpus[index % 4], line)
        await cpu_flush(env, cpus[index % 4], line)
    reads_before = env.home.stats[f"proxy_op{defs.FAB_MEM_RD}"]
    ops = [env.l1.read(line) for line in lines]
    await env.wait_until(lambda: env.home.stats[f"proxy_op{defs.FAB_MEM_RD}"] - reads_before >= len(lines), 20000,
                         "the client misses' MemRd at the device")
    assert all(op.path == "link" for op in ops), "a GPU read of a host-held line did not take the link"
    flushes = env.home.stats["device_flushes"]
    open_at_flush = {}

    async def note_flush():
        while "lines" not in open_at_flush:
            await RisingEdge(dut.clk)
            if env.home.stats["device_flushes"] > flushes:
                open_at_flush["lines"] = [line for line in lines if env.home.entry(line).busy]

    watcher = cocotb.start_soon(note_flush())
    await reset_agent(env, "dev")
    await env.wait_until(lambda: env.filter.trusted, 60000, "DeviceFlushDone after the device reset")
    await watcher
    assert open_at_flush.get("lines"), \
        "no client miss of the eight lines was open when the home took DevFlushReq"
    await env.drain(limit=60000)
    await env.settle(limit=60000)
    held = env.home.device_lines_held()
    uncovered = [line for line in held if env.filter.covered_since(line) is None]
    assert not uncovered, f"lines {[hex(line) for line in uncovered]} held by a host cache and not covered"
    env.filter.check_quiet()
    dut._log.info(f"{len(open_at_flush['lines'])} client misses open at DevFlushReq")
    env.finish("flush_done_with_client_misses")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_host_while_device_holds_request(dut):
    """The host agent is reset while the device's tracker holds a MemRead (GDDR answers in 300 cycles):
    the orphaned tracker sends nothing, the home's request is sent again, and the CPU load completes."""
    env = await start(dut, gddr_latency=300)
    line = env.gpu_lines(1, base=0x3100)[0]
    result = []
    loading = env.home.cpu_read("cpu0", line, result)
    await env.wait_until(lambda: env.filter.requests, 20000, "MemRead at the device")
    await reset_agent(env, "host")
    await env.wait_until(lambda: loading.fired, 60000, "CPU load after the host reset")
    assert result and result[0] is not None, "the CPU load failed"
    assert env.home.stats["proxy_requests_resent"], "the home never sent its MemRd again"
    await env.settle()
    env.filter.check_quiet()
    env.finish("reset_host_while_device_holds_request")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_host_loses_posted_write(dut):
    """A CPU claims D, writes it and evicts it. The host agent is reset between MemWrAccept and
    MemWrRetired, so the home poisons D: CPU reads fail until a CPU rewrites all of D, and a GPU read
    through the link gets SLVERR."""
    env = await start(dut, gddr_latency=200)
    line = env.gpu_lines(1, base=0x3200)[0]
    claimed = env.home.cpu_store_line("cpu0", line)
    await env.wait_until(lambda: claimed.fired, 30000, "MemClaim and whole-line store")
    await cpu_write(env, "cpu0", line, random_bytes(env, 16, 16))
    evicted = env.home.cpu_flush("cpu0", line)
    await env.wait_until(lambda: evicted.fired, 30000, "MemWrAccept of the eviction")
    await reset_agent(env, "host", hold=4)
    assert env.home.entry(line).poisoned, "the home did not poison D"
    assert await cpu_read(env, "cpu1", line) is None, "a CPU read of poisoned D returned data"
    read = env.read(line << defs.LINE_SHIFT, 2, 6)
    await read.wait()
    assert read.data.resp != 0, "a GPU read of poisoned D through the link returned OKAY"
    await env.drain()
    done = env.home.cpu_store_line("cpu2", line)
    await env.wait_until(lambda: done.fired, 30000, "whole-line store to D")
    assert not env.home.entry(line).poisoned, "a whole-line store left D poisoned"
    assert await cpu_read(env, "cpu3", line) is not None
    await cpu_flush(env, "cpu3", line)
    await env.settle()
    env.filter.check_quiet()
    env.finish("reset_host_loses_posted_write")


class HostRequestBuffer:
    """Counts the ReadSectors in the host agent's REQ receive buffer from the flits at its PHY.

    A header is in the buffer from its arrival until the host returns its REQ
    credit. The count is taken when the peer's INIT with JUST_RESET reaches
    the host, which is when the host's link goes down. No flit is corrupted
    here, so every sequenced flit is taken in order.
    """

    def __init__(self, env):
        self.env = env
        self.arrived = []
        self.returned = 0
        self.changed = 0
        self.link_up = True
        self.at_link_down = None
        self.running = True

    @property
    def held(self):
        return len(self.arrived) - self.returned

    async def run(self):
        env = self.env
        dut = env.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.host_rst_n.value):
                continue

            # REQ credits the host returns
            if int(dut.host_tx_valid.value):
                word = Flit.decode(int(dut.host_tx_flit.value)).word
                if word.sequenced and not word.init and word.credits[defs.CH_REQ]:
                    self.returned += word.credits[defs.CH_REQ]
                    self.changed = env.cycle

            # REQ headers the host receives
            if not int(dut.host_rx_valid.value):
                continue
            raw = int(dut.host_rx_flit.value)
            if not crc_good(raw):
                continue
            flit = Flit.decode(raw)
            if flit.word.init:
                if flit.word.just_reset and self.link_up:
                    self.at_link_down = self.arrived[self.returned:]
                    self.arrived = []
                    self.returned = 0
                self.link_up = False
                continue
            self.link_up = True
            if not flit.word.sequenced:
                continue
            for index, kind in enumerate(flit.word.kinds):
                if kind == defs.KIND_REQ:
                    self.arrived.append(Header.decode(flit.slot(index)))
                    self.changed = env.cycle


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_device_request_in_receive_buffer(dut):
    """GPU sector reads of 240 lines at a DDR latency of 3,000 fill the 128 client MSHRs, so the rest of
    their ReadSectors wait in the host's REQ receive buffer when the device agent is reset. The host drops
    them: no RdShared for their lines reaches the home, the orphaned misses finish with CompAck, and reads
    after bring-up that reuse the tags, those lines included, return their own data."""
    env = await start(dut, ddr_latency=3000, watchdog_cycles=20000)
    count = 240
    lines = env.cpu_lines(count, base=0x2800)
    env.read(env.cpu_lines(1, base=0x27F0)[0] << defs.LINE_SHIFT, 1, 4)
    await env.drain()
    buffer = HostRequestBuffer(env)
    monitor = cocotb.start_soon(buffer.run())
    asked = []
    take = env.home.on_req

    def on_req(req):
        asked.append((env.cycle, req.op, req.line))
        take(req)

    env.home.on_req = on_req
    for line in lines:
        env.read(line << defs.LINE_SHIFT, 1, 4)

    # wait for the host to stop taking requests
    await env.wait_until(lambda: buffer.held > 0 and env.cycle - buffer.changed > 200, 4000,
                         "ReadSectors held in the host's REQ receive buffer")
    held = buffer.held
    await reset_agent(env, "dev")
    await env.wait_until(lambda: buffer.at_link_down is not None, 200, "the host's link down")
    dropped = buffer.at_link_down
    down_cycle = env.cycle
    assert len(dropped) == held, f"{held} ReadSectors held before the reset, {len(dropped)} at link down"
    assert held >= 64, f"only {held} ReadSectors waited in the host's REQ receive buffer"
    assert all(header.opcode == defs.OP_READ_SECTORS for header in dropped)
    dropped_lines = {header.line for header in dropped}
    assert dropped_lines <= set(lines), "a request in the receive buffer is not one of the stalled reads"
    env.coverage.event("request_in_receive_buffer_at_link_down")
    dut._log.info(f"{len(dropped)} ReadSectors in the host's REQ receive buffer at link down, "
                  f"{sum(1 for _, op, _ in asked if op == defs.FAB_RD_SHARED)} RdShared sent before it")

    # orphaned misses finish at the home; nothing from the buffer is served
    await env.wait_until(lambda: env.filter.trusted, 60000, "DeviceFlushDone after the device reset")
    env.home.ddr_latency = 20
    await env.wait_until(lambda: not env.home.comp_acks and env.sched.idle(), 12000,
                         "CompAck of every orphaned client miss")
    served = [(cycle, line) for cycle, op, line in asked if line in dropped_lines]
    assert not served, f"requests dropped at link down (cycle {down_cycle}) reached the home: {served[:4]}"
    await env.drain(limit=40000)
    env.check_link_quiet()

    # tags reused after bring-up, on new lines and on the dropped ones
    before = env.failed_reads()
    new_lines = env.cpu_lines(count, base=0x2A00)
    for index, line in enumerate(new_lines):
        env.read(line << defs.LINE_SHIFT, 1, 4)
        if index < len(dropped):
            env.read(dropped[index].line << defs.LINE_SHIFT, 2, 6)
    await env.drain(limit=40000)
    assert env.failed_reads() == before, "SLVERR on reads after bring-up"
    await env.settle()
    env.check_link_quiet()
    buffer.running = False
    await monitor
    env.finish("reset_device_request_in_receive_buffer")


async def two_resets(env, first, first_hold, gap, second_hold):
    """Reset `first` over `first_hold` rising edges and the other agent over `second_hold`, starting
    `gap` cycles after the first (0: in the same cycle, None: never)."""
    dut = env.dut
    second = "host" if first == "dev" else "dev"
    resets = [(first, 0, first_hold)] + ([] if gap is None else [(second, gap, second_hold)])
    schedule = {}
    for name, start, hold in resets:
        schedule.setdefault(start, []).append((name, 0))
        schedule.setdefault(start + hold, []).append((name, 1))
    for cycle in range(max(schedule) + 1):
        await FallingEdge(dut.clk)
        for name, level in schedule.get(cycle, []):
            getattr(dut, f"{name}_rst_n").value = level
            if level:
                continue
            if name == "dev":
                env.gpu.device_reset()
            env.gpu.link_disrupted()


async def close_resets(dut, first, gaps):
    """Traffic both ways with CPU caches holding dirty GPU-memory lines, and one round of two resets for
    each gap. The PHY delays and reset lengths are drawn from the seed.

    The first reset of the last round is held over one rising edge. The others last 2 to 8 cycles, so a
    fault of the one-edge reset alone does not hide the rest of the sweep.
    """
    draw = random.Random(test_seed() * 7 + len(first))
    delays = {"to_host_delay": draw.randint(2, 12), "to_device_delay": draw.randint(2, 12)}
    dut._log.info(f"PHY delays {delays}")
    env = await start(dut, transmit_logs=True, **delays)
    await wait_trusted(env)
    gpu_lines = mixed_lines(env, regions=24, lines_per_region=2)
    cpu_lines = env.cpu_lines(32, base=0x2600)
    env.home.start_cpus(gpu_lines, operations=int(40 * len(gaps) * scale()), store_lines=gpu_lines, think=20,
                        skip_gpu_writes=True)
    rounds = []
    for index, gap in enumerate(gaps):
        holds = (1 if index == len(gaps) - 1 else draw.randint(2, 8), draw.randint(2, 8))
        tasks = [cocotb.start_soon(gpu_traffic(env, gpu_lines, int(40 * scale()))),
                 cocotb.start_soon(cpu_memory_traffic(env, cpu_lines, int(30 * scale())))]
        await env.wait_cycles(draw.randint(100, 200))
        rounds.append((env.cycle, gap, holds))
        dut._log.info(f"{first} reset in cycle {env.cycle}, the other {gap} cycles later, held {holds}")
        await two_resets(env, first, holds[0], gap, holds[1])
        await env.wait_link_up()
        for task in tasks:
            await task
        await env.drain(limit=40000)
        await env.wait_until(lambda: env.filter.trusted, 40000, "DeviceFlushDone after the resets")
    dut._log.info(f"PHY delays {delays}; {first} reset first at (cycle, gap, holds) {rounds}")
    await check_after_resets(env, cpu_lines)
    return env


async def check_after_resets(env, cpu_lines):
    """Everything settles with every request answered and every flit of the last session taken in order,
    and writes and reads of CPU memory after the last reset succeed."""
    dut = env.dut
    # at RK_TEST_SCALE 2 the CPU operations can outlast the rounds by tens of thousands of cycles
    await env.cpus_finish()
    await env.settle(limit=60000)
    env.filter.check_quiet()
    env.check_link_quiet()
    await env.check_flit_delivery()

    # Host resets poison every CPU line the client held, which after many rounds can be all of
    # them, so the reads after bring-up also cover lines first written after the last reset.
    fresh = env.cpu_lines(16, base=0x2680)
    failed_writes = env.gpu.slverr_writes
    for line in fresh:
        env.write((line << defs.LINE_SHIFT) + env.rng.randrange(96), bytes(env.rng.getrandbits(8) for _ in range(32)))
    await env.drain()
    assert env.gpu.slverr_writes == failed_writes, "SLVERR on writes after the last reset"
    poisoned = sum(1 for line in cpu_lines if env.memory.order(line).poisoned)
    dut._log.info(f"{poisoned} of {len(cpu_lines)} CPU lines poisoned by the host resets")
    await reads_after_bring_up(env, cpu_lines + fresh, int(40 * scale()))
    dut._log.info(env.summary())


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_soon_after_host_reset(dut):
    """The host agent is reset, and the device agent 16 to 30 cycles after, while the host's INIT flits and
    its first sequenced flits may still be in the PHY. Every packet arrives once and in order, both links
    come up, reads return the model's data or SLVERR across the resets, and the run ends clean."""
    env = await close_resets(dut, "host", list(range(16, 31)))
    env.finish("device_reset_soon_after_host_reset")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_reset_soon_after_device_reset(dut):
    """The device agent is reset, and the host agent 0 to 60 cycles after, with the same checks."""
    env = await close_resets(dut, "dev", list(range(0, 61, 3)))
    env.finish("host_reset_soon_after_device_reset")


def note_packets(env, opcode, seen):
    """Append (cycle, line, mask) of every device-bound packet of `opcode` the link monitor sees."""
    take = env.link.to_device

    def on_device(cycle, packet):
        if packet.header.opcode == opcode:
            seen.append((cycle, packet.header.line, packet.header.mask))
        take(cycle, packet)

    env.link.to_device = on_device


async def home_proxy_request(env, generator, line, op):
    """Start one of the home's proxy requests and return its record once the home has queued it."""
    env.sched.spawn(generator)
    found = []

    def queued():
        found.extend(r for r in env.home.proxy.values() if r.line == line and r.op == op and not r.sent)
        return bool(found)

    await env.wait_until(queued, 100, f"proxy request {op:#x} of line {line:#x}")
    return found[0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def proxy_answer_taken_at_link_down(dut):
    """At PHY delays of 2, with the home holding every m_fab_dat credit, the device answers the home's MemRd
    of X and is reset just after the MemReadData's last flit, so that the host's link goes down about when
    its proxy takes the answer's second beat. 40 cycles later the home sends MemWr of X (mask 0x0F). The
    read was answered, so the MemWrite must go out on the link at once, and MemWrRetired must reach the
    home once the credits return.

    The proxy's take is not seen at the ports, so the reset is swept over the cycles after the last flit,
    held over two rising edges and then one.
    """
    env = await start(dut, to_host_delay=2, to_device_delay=2)
    await wait_trusted(env)
    writes = []
    note_packets(env, defs.OP_MEM_WRITE, writes)
    home = env.home
    rounds = []
    for index, (hold, offset) in enumerate([(2, offset) for offset in range(6)] + [(1, offset) for offset in range(4)]):
        region = env.gpu_lines(1, base=0x4000 + 16 * index)[0]
        fillers, line = [region + offset_line for offset_line in range(8)], region + 8

        # spend the agent's m_fab_dat credits on answers to other reads, until answers wait in the proxy
        await env.wait_until(lambda: not home.proxy and not env.fabric.owed["dat"], 4000, "m_fab_dat credits back")
        env.fabric.channel_hold["dat"] = 1.0
        for filler in fillers:
            env.sched.spawn(home._proxy_read(filler))
        await env.wait_cycles(300)
        waiting = sum(1 for request in home.proxy.values() if request.line in fillers)
        assert waiting, "every filler was answered, so the answer of X would not wait for a credit"

        # MemRd of X, and the device reset just after its answer
        last_flit = cocotb.start_soon(packet_on_tap(env, "device_tx", defs.OP_MEM_READ_DATA, whole=True))
        read = await home_proxy_request(env, home._proxy_read(line), line, defs.FAB_MEM_RD)
        sent = await last_flit
        dut._log.info(f"MemReadData of X ended at device_tx in cycle {sent}, device reset {offset} cycles later, "
                      f"held {hold}")
        await env.wait_cycles(offset)
        await hold_reset(env, "dev", hold=hold)
        await env.wait_cycles(40 - hold)
        write = await home_proxy_request(env, home._proxy_write(line, {s: bytes([index] * 16) for s in range(4)}),
                                         line, defs.FAB_MEM_WR)
        written = env.cycle
        await env.wait_until(lambda: any(seen[1] == line for seen in writes), 400,
                             f"MemWrite of X ({line:#x}) on the link, round {index}")
        rounds.append((sent, offset, hold, written, next(seen[0] for seen in writes if seen[1] == line)))

        # the answer and MemWrRetired once the credits return
        del env.fabric.channel_hold["dat"]
        await env.wait_until(lambda: read.answered and write.retired, 4000,
                             f"MemRd answer and MemWrRetired of X ({line:#x}), round {index}")
        assert write.err == defs.ERR_OK, f"MemWrRetired of X with err {write.err}"
        await env.wait_until(lambda: env.filter.trusted, 20000, "DeviceFlushDone after the device reset")
    dut._log.info(f"MemReadData last flit, reset offset, hold, MemWr at the home, MemWrite on the link: {rounds}")
    await env.settle()
    env.filter.check_quiet()
    env.finish("proxy_answer_taken_at_link_down")


# MemWrite waiting for WRT credits at a device reset

FILLER_WRITES = 128
BURST_WRITES = 64
# Device resets relative to the run-out of credits that the first round measures. The INIT with
# JUST_RESET reaches the host 9 cycles after the reset starts, so its link goes down from 13 cycles before
# the run-out to 13 after.
WAITING_RESET_OFFSETS = (-22, -16, -12, -9, -6, -3, 0, 4)


class HostWrtCredits:
    """The host agent's WRT credits and the MemWrites it sends, from the flits at its PHY.

    The credits load from each INIT the host receives while its own link is
    down, or from an INIT with JUST_RESET, which also takes the host's link
    down. No flit is corrupted here, so every sequenced flit the host receives
    is taken in order. A MemWrite waits while the oldest write of `watched` that
    has had its MemWrAccept is not on the link and needs more slots than the
    credits left.
    """

    def __init__(self, env):
        self.env = env
        self.credits = None
        self.host_up = False
        self.next_seq = 0
        self.sent = {}
        self.watched = set()
        self.waiting_since = None
        self.link_downs = []

    def waiting(self):
        if self.credits is None:
            return False
        unsent = [request for request in self.env.home.proxy.values()
                  if request.op == defs.FAB_MEM_WR and request.accepted and request.line in self.watched
                  and request.line not in self.sent]
        if not unsent:
            return False
        oldest = min(unsent, key=lambda request: request.number)
        return self.credits < defs.popcount(oldest.mask) + 1

    async def run(self):
        env = self.env
        dut = env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.host_rst_n.value):
                self.credits = None
                self.host_up = False
                continue

            # credits the device gives and returns
            if int(dut.host_rx_valid.value) and crc_good(int(dut.host_rx_flit.value)):
                flit = Flit.decode(int(dut.host_rx_flit.value))
                if flit.word.init:
                    if flit.word.just_reset and self.host_up:
                        self.link_downs.append((env.cycle, self.waiting()))
                    if flit.word.just_reset or not self.host_up:
                        self.credits = (flit.slot(0) >> 16) & 0xFFFF
                elif flit.word.sequenced and self.credits is not None:
                    self.credits += flit.word.credits[defs.CH_WRT]

            # WRT packets the host starts
            if int(dut.host_tx_valid.value):
                flit = Flit.decode(int(dut.host_tx_flit.value))
                self.host_up = not flit.word.init
                if flit.word.init:
                    self.next_seq = 0
                elif flit.word.sequenced and flit.word.seq == self.next_seq:
                    self.next_seq = (self.next_seq + 1) % defs.SEQ_MOD
                    for index, kind in enumerate(flit.word.kinds):
                        if kind == defs.KIND_WRT:
                            header = Header.decode(flit.slot(index))
                            self.credits -= header.data_slots + 1
                            self.sent.setdefault(header.line, env.cycle)

            if self.waiting_since is None and self.waiting():
                self.waiting_since = env.cycle


def posted_write(home, line, sectors, requests):
    request = yield from home._proxy_write(line, sectors)
    requests.append(request)


async def memwrite_at_full_wrt_round(env, credits, number, offset):
    """One round of device_reset_with_memwrite_at_full_wrt. With `offset` None the reset follows the run-out
    of credits as it is seen, and otherwise comes `offset` cycles into the burst. Returns the cycles from
    the burst's start to the run-out, to the reset and to the host's link down, and whether a MemWrite
    waited at that link down."""
    home = env.home
    gddr = env.gddr
    base = 0x9000 + 0x100 * number
    lines = env.gpu_lines(BURST_WRITES, base=base)
    fillers = env.gpu_lines(FILLER_WRITES, base=base + 0x40)

    # claim every line, so that the filter covers the writes
    claims = [home._directed(home._proxy_read(line, claim=True)) for line in lines + fillers]
    await env.wait_until(lambda: all(claim.fired for claim in claims), 4000, "MemClaimDone of every line")
    images = {line: bytearray(gddr.read_line(line)) for line in lines}

    # orphaned MemWrites hold every tracker of the device's handler
    gddr.write_hold = True
    for line in fillers:
        home._directed(home._proxy_write(line, {0: bytes(env.rng.getrandbits(8) for _ in range(16))}))
    await env.wait_until(lambda: all(line in credits.sent for line in fillers)
                         and credits.credits == defs.RX_DEPTH[defs.CH_WRT], 4000,
                         "the filler MemWrites taken from the device's WRT receive buffer")
    await hold_reset(env, "host", hold=4)
    await env.wait_link_up()

    # the burst, one MemWr a cycle
    credits.watched = set(lines)
    credits.waiting_since = None
    downs = len(credits.link_downs)
    requests = []
    start = env.cycle
    for index, line in enumerate(lines):
        mask = defs.FULL_MASK if index % 2 == 0 else env.rng.randrange(1, defs.FULL_MASK)
        sectors = {sector: bytes(env.rng.getrandbits(8) for _ in range(16)) for sector in defs.mask_sectors(mask)}
        for sector, data in sectors.items():
            images[line][16 * sector:16 * sector + 16] = data
        env.sched.spawn(posted_write(home, line, sectors, requests))
        await env.wait_cycles(1)

    # the device reset, then GPU memory takes writes again
    if offset is None:
        await env.wait_until(lambda: credits.waiting_since is not None, 2000, "a MemWrite waiting for WRT credits")
        await env.wait_cycles(4)
    elif start + offset > env.cycle:
        await env.wait_cycles(start + offset - env.cycle)
    reset = env.cycle
    gddr.write_hold = False
    await hold_reset(env, "dev", hold=2)
    await env.wait_until(lambda: len(credits.link_downs) > downs, 200, "the host's link down")
    down, waiting = credits.link_downs[-1]
    if waiting:
        env.coverage.event("memwrite_waiting_at_link_down")

    # every write done and in GPU memory
    await env.wait_link_up()
    await env.wait_until(lambda: env.filter.trusted, 20000, "DeviceFlushDone after the device reset")
    assert not env.filter.writes_open_at_flush_done, \
        f"DeviceFlushDone reached the device with MemWrites {env.filter.writes_open_at_flush_done} open"
    await env.wait_until(lambda: len(requests) == len(lines) and all(request.retired for request in requests), 4000,
                         f"MemWrRetired of all {len(lines)} writes, round {number}")
    failed = [hex(request.line) for request in requests if request.err != defs.ERR_OK]
    assert not failed, f"MemWrRetired with an error for lines {failed}"
    for line in lines:
        assert gddr.read_line(line) == bytes(images[line]), f"GPU memory line {line:#x} differs from the home's write"
    run_out = None if credits.waiting_since is None else credits.waiting_since - start
    env.dut._log.info(f"round {number}: burst from cycle {start}, credits ran out {run_out} cycles into it, "
                      f"device reset at {reset - start}, host link down at {down - start}, MemWrite waiting {waiting}")
    return run_out, reset - start, down - start, waiting


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_with_memwrite_at_full_wrt(dut):
    """GPU memory takes no writes, and the home sends 64 MemWr to distinct lines, one a cycle, half of them
    full lines and half with random masks, until the host agent's WRT credits run out and its proxy has
    MemWrites waiting. The device agent is then reset. Every write is sent again, MemWrRetired comes
    without error, DeviceFlushDone comes after the last MemWriteDone, and GPU memory holds each line as
    the home wrote it.

    The proxy has as many tags as the handler has trackers, so within one session the handler takes every
    MemWrite off the WRT receive buffer. Each round therefore first leaves 128 MemWrites in the trackers
    and resets the host agent, and the orphaned trackers, which wait for GPU memory, leave the burst in the
    buffer. The burst is larger than the credits by about 200 slots, so the proxy still has writes to offer
    once the packer's WRT queue is full. The first round resets the device a few cycles after the credits
    are seen to run out, and the others at offsets around that moment, so that the host's link goes down
    before it in some rounds and while a MemWrite waits in others.
    """
    env = Loopback(dut, fabric_hold=0.0)
    credits = HostWrtCredits(env)
    cocotb.start_soon(credits.run())
    await env.start()
    env.fabric.send_gap_rate = 0.0
    await wait_trusted(env)

    first = await memwrite_at_full_wrt_round(env, credits, 0, None)
    rounds = [first]
    run_out = first[0]
    for number, offset in enumerate(WAITING_RESET_OFFSETS, start=1):
        rounds.append(await memwrite_at_full_wrt_round(env, credits, number, run_out + offset))
    dut._log.info(f"run-out, reset, host link down (cycles into the burst), MemWrite waiting: {rounds}")

    early = [down for run_out, _, down, waiting in rounds if not waiting and (run_out is None or run_out > down)]
    waited = [down for _, _, down, waiting in rounds if waiting]
    assert waited, f"no link down came while a MemWrite waited for WRT credits: {rounds}"
    assert early, f"every link down came after the WRT credits ran out: {rounds}"
    await env.settle()
    env.filter.check_quiet()
    env.finish("device_reset_with_memwrite_at_full_wrt")


# Random reset pairs

@dataclass
class ResetTrial:
    to_host_delay: int
    to_device_delay: int
    first: str
    first_hold: int
    gap: int
    second_hold: int
    recall: bool

    def __str__(self):
        second = "host" if self.first == "dev" else "dev"
        then = (f"{second} not reset" if self.gap is None
                else f"{second} {self.gap} cycles after it held {self.second_hold}")
        return (f"PHY delays to host {self.to_host_delay} to device {self.to_device_delay}, "
                f"{self.first} reset first held {self.first_hold}, {then}{', recall in flight' if self.recall else ''}")


def reset_hold(draw):
    return 1 if draw.random() < 0.3 else draw.randint(1, 8)


def draw_any_timing(draw):
    if draw.random() < 0.15:
        gap = 0
    elif draw.random() < 0.08:
        gap = None
    else:
        gap = draw.randint(0, 60)
    return ResetTrial(draw.randint(0, defs.PHY_MAX_DELAY), draw.randint(0, defs.PHY_MAX_DELAY),
                      draw.choice(("dev", "host")), reset_hold(draw), gap, reset_hold(draw), draw.random() < 0.5)


def draw_delay_limits(draw):
    """Delays near the ends of the range, and half the gaps placed so that the second agent's reset cuts
    off the INITs it sends in answer to the first agent's, just as the first agent's quiet time ends."""
    ends = (0, 1, 2, defs.PHY_MAX_DELAY - 2, defs.PHY_MAX_DELAY - 1, defs.PHY_MAX_DELAY)
    trial = ResetTrial(draw.choice(ends), draw.choice(ends), draw.choice(("dev", "host")), reset_hold(draw), 0,
                       reset_hold(draw), draw.random() < 0.5)
    back = trial.to_host_delay if trial.first == "host" else trial.to_device_delay
    if draw.random() < 0.5:
        trial.gap = draw.randint(0, 60)
    else:
        trial.gap = min(60, max(0, trial.first_hold + defs.LINK_QUIET - back + draw.randint(-8, 4)))
    return trial


def dirty_device_lines(env):
    home = env.home
    return sum(1 for cpu in home.cpus for line, (state, _, dirty) in cpu.lines.items()
               if home.is_device(line) and state in (defs.MOESI_M, defs.MOESI_O) and dirty)


async def change_delays(env, trial):
    """Both agents are held in reset until neither PHY lane holds a flit, and the delays change then.

    A lane is a shift register tapped at its delay, so moving the tap with flits in it would drop or
    repeat them. Both agents start again together, as after power-on.
    """
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 0
    dut.host_rst_n.value = 0
    env.gpu.device_reset()
    env.gpu.link_disrupted()
    await env.wait_cycles(defs.PHY_MAX_DELAY + 2)
    await FallingEdge(dut.clk)
    env.to_host_delay = trial.to_host_delay
    env.to_device_delay = trial.to_device_delay
    dut.to_host_delay.value = trial.to_host_delay
    dut.to_device_delay.value = trial.to_device_delay
    await env.wait_cycles(2)
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 1
    dut.host_rst_n.value = 1
    await env.wait_link_up()
    await env.wait_until(lambda: env.filter.trusted, 40000, "DeviceFlushDone after the delays changed")


async def random_reset_pairs(dut, name, draw_trial, trials):
    """Per trial: new PHY delays, traffic both ways with CPU caches holding dirty GPU-memory lines, and the
    drawn pair of resets. Each trial ends drained, with the filter trusted and the last session's flits
    taken in order."""
    draw = random.Random(test_seed() * 13 + len(name))
    env = await start(dut, transmit_logs=True)
    await wait_trusted(env)
    gpu_lines = mixed_lines(env, regions=96, lines_per_region=1)
    store_lines = env.gpu_lines(32, base=0x6000)
    fill_base = env.gpu_lines(1, base=0x8000)[0]
    fill_lines = [fill_base + region * defs.REGION_LINES + env.rng.randrange(defs.REGION_LINES) for region in range(72)]
    cpu_lines = env.cpu_lines(32, base=0x2600)
    cpus = [cpu.name for cpu in env.home.cpus]
    env.home.start_cpus(gpu_lines, operations=5 * trials, store_lines=gpu_lines, think=20, skip_gpu_writes=True)
    for index in range(trials):
        trial = draw_trial(draw)
        await change_delays(env, trial)
        tasks = [cocotb.start_soon(gpu_traffic(env, gpu_lines, 40)),
                 cocotb.start_soon(cpu_memory_traffic(env, cpu_lines, 30))]
        # Whole-line stores clear the poison that host resets leave on these lines, where a partial
        # store would fail. Trials take the lines in turn, so a claim still open is not repeated.
        for number, line in enumerate(store_lines[4 * index % len(store_lines):][:4]):
            env.home.cpu_store_line(cpus[number], line)
        await env.wait_until(lambda: dirty_device_lines(env) >= 2, 4000, "dirty GPU-memory lines in CPU caches")
        if trial.recall:
            # CPU loads of 72 regions overfill the 64-entry filter
            for number, line in enumerate(fill_lines):
                env.home.cpu_read(cpus[number % len(cpus)], line, [])
            await env.wait_until(lambda: env.filter.recalls, 4000, "a recall in flight")
            await env.wait_cycles(env.rng.randint(0, 60))
        else:
            await env.wait_cycles(env.rng.randint(20, 150))
        dut._log.info(f"trial {index} in cycle {env.cycle}: {trial}, {dirty_device_lines(env)} dirty GPU-memory "
                      f"lines in CPU caches")
        await two_resets(env, trial.first, trial.first_hold, trial.gap, trial.second_hold)
        await env.wait_link_up()
        for task in tasks:
            await task
        await env.drain(limit=40000)
        await env.wait_until(lambda: env.filter.trusted, 40000, f"DeviceFlushDone after trial {index}")
        await env.check_flit_delivery()
    dut._log.info(f"{trials} trials passed by cycle {env.cycle}, {env.filter.recalls_done} recalls")
    await check_after_resets(env, cpu_lines)
    env.finish(name)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_reset_pairs_any_timing(dut):
    """Trials of two resets with the PHY delays, the agent reset first, both lengths and the gap drawn
    over their whole ranges. Both links restart from sequence 0 together, every packet arrives once and in
    order, and every read returns the model's data or SLVERR."""
    await random_reset_pairs(dut, "random_reset_pairs_any_timing", draw_any_timing, int(56 * scale()))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_reset_pairs_at_delay_limits(dut):
    """The same with PHY delays near 0 and 24 and gaps around the end of the first agent's quiet time."""
    await random_reset_pairs(dut, "random_reset_pairs_at_delay_limits", draw_delay_limits, int(40 * scale()))


# Follow-up read after the link returns

FIRST_ID = 514
SECOND_ID = 607


@dataclass
class FollowUpShape:
    """Two reads of one CPU-memory line: the first opens the MSHR and has its answer in before the host
    reset, the second asks only for sectors the first did not and comes once the link is up again.
    A read is (offset, beats, size, burst). The holder is the CPU access made to the line beforehand;
    without one the client alone holds the line, so the host reset poisons it."""
    first: tuple
    second: tuple
    holder: str
    after_walk: bool
    other_reads: int = 0
    second_id: int = SECOND_ID

    def __str__(self):
        holder = {"cpu_load": "loaded by a CPU", "cpu_store": "stored by a CPU", None: "held by the client alone"}
        return (f"sectors {sector_span(*self.first[:3]):#04x} on ID {FIRST_ID}, then {sector_span(*self.second[:3]):#04x} "
                f"on ID {self.second_id} {'after' if self.after_walk else 'during'} the walk, line {holder[self.holder]}, "
                f"{self.other_reads} other reads")


FOLLOW_UP_SHAPES = [
    FollowUpShape((0, 2, 5, defs.BURST_WRAP), (112, 1, 4, defs.BURST_INCR), "cpu_load", True),
    FollowUpShape((32, 1, 4, defs.BURST_INCR), (64, 1, 6, defs.BURST_INCR), "cpu_store", False),
    FollowUpShape((64, 1, 6, defs.BURST_INCR), (0, 1, 5, defs.BURST_INCR), "cpu_load", True, other_reads=6),
    FollowUpShape((16, 2, 4, defs.BURST_INCR), (96, 2, 4, defs.BURST_WRAP), "cpu_store", True, second_id=FIRST_ID),
    FollowUpShape((0, 2, 5, defs.BURST_WRAP), (112, 1, 4, defs.BURST_INCR), None, True),
]


def sector_span(offset, beats, size):
    first = offset // defs.SECTOR_BYTES
    count = max(1, (beats << size) // defs.SECTOR_BYTES)
    return sum(1 << (first + index) for index in range(count))


class LineRequests:
    """ReadSectors of one line and their answers, as the link monitor takes them at the PHY taps."""

    def __init__(self, env):
        self.line = None
        self.requests = []
        take_request, take_answer = env.link.to_host, env.link.to_device

        def to_host(cycle, packet):
            header = packet.header
            if header.opcode == defs.OP_READ_SECTORS and header.line == self.line:
                self.requests.append({"cycle": cycle, "tag": header.tag, "mask": header.mask, "answer": None})
            take_request(cycle, packet)

        def to_device(cycle, packet):
            header = packet.header
            if header.opcode in (defs.OP_READ_DATA, defs.OP_READ_ERROR):
                for request in self.requests:
                    if request["answer"] is None and (request["tag"], request["mask"]) == (header.tag, header.mask):
                        request["answer"] = (cycle, header.opcode)
                        break
            take_answer(cycle, packet)

        env.link.to_host, env.link.to_device = to_host, to_device

    def follow(self, line):
        self.line = line
        self.requests = []

    def asking(self, mask, after):
        return [request for request in self.requests if request["mask"] & mask and request["cycle"] >= after]


async def device_link_down(env):
    """The cycle in which the next good INIT with JUST_RESET reaches the device's PHY input."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.dev_rst_n.value) or not int(dut.device_rx_valid.value):
            continue
        raw = int(dut.device_rx_flit.value)
        if crc_good(raw):
            word = Flit.decode(raw).word
            if word.init and word.just_reset:
                return env.cycle


def shape_read(env, line, read, arid):
    offset, beats, size, burst = read
    return env.read((line << defs.LINE_SHIFT) + offset, beats, size, burst=burst, arid=arid)


async def follow_up_round(env, taps, index, shape):
    dut = env.dut
    r_channel = env.axi.read_if.r_channel
    line = env.cpu_lines(1, base=0x2C00 + 16 * index)[0]
    first_mask, second_mask = sector_span(*shape.first[:3]), sector_span(*shape.second[:3])
    what = f"round {index} ({shape}), line {line:#x}"
    taps.follow(line)

    # line state at the home
    if shape.holder == "cpu_load":
        await cpu_read(env, "cpu0", line)
    elif shape.holder == "cpu_store":
        await cpu_write(env, "cpu1", line, random_bytes(env, 40, 8))

    # first read, its answer in while R is held
    r_channel.pause = True
    first = shape_read(env, line, shape.first, FIRST_ID)
    await env.wait_until(lambda: taps.requests, 400, f"ReadSectors of the first read, {what}")
    opened = taps.requests[0]
    assert opened["mask"] == first_mask, f"{what}: the first read asked for {opened['mask']:#04x}"
    others = [shape_read(env, other, (16 * env.rng.randrange(8), 1, 4, defs.BURST_INCR), None)
              for other in env.cpu_lines(shape.other_reads, base=0x2C08 + 16 * index)]
    await env.wait_until(lambda: opened["answer"] is not None, 4000, f"answer to the first read, {what}")
    answered, opcode = opened["answer"]
    assert opcode == defs.OP_READ_DATA, f"{what}: the first read was answered by {opcode:#x}"
    await env.wait_cycles(8)
    record = next(r for r in env.gpu.reads[FIRST_ID] if r.burst.line == line)
    assert not record.beats, f"{what}: the first read had R beats before the reset"

    # host reset, and the link back
    link_down = cocotb.start_soon(device_link_down(env))
    await hold_reset(env, "host")
    await env.wait_link_up()
    down = await link_down
    assert answered < down, f"{what}: ReadData in cycle {answered}, the device's link down in {down}"
    if shape.after_walk:
        # The walk starts 16 cycles after link_down, later while an older packet leaves, and visits one
        # MSHR a cycle. The 64 cycles on top cover that late start.
        walk_end = down + 16 + int(dut.MSHRS.value) + 64
        await env.wait_until(lambda: env.cycle >= walk_end, 2000, "the end of the link-down walk")
    poisoned = env.memory.order(line).poisoned
    assert poisoned == (shape.holder is None), f"{what}: poisoned {poisoned} after the host reset"

    # the follow-up, and other IDs' reads of fresh lines
    asked = env.cycle
    dut._log.info(f"{what}: ReadData in cycle {answered}, the device's link down in {down}, second read from {asked}")
    second = shape_read(env, line, shape.second, shape.second_id)
    fresh = [shape_read(env, other, (16 * env.rng.randrange(8), 1, 4, defs.BURST_INCR), None)
             for other in env.cpu_lines(shape.other_reads, base=0x3C00 + 16 * index)]
    await env.wait_until(lambda: taps.asking(second_mask, asked), 400, f"ReadSectors of the second read, {what}")
    follow_up = taps.asking(second_mask, asked)[0]
    assert (follow_up["tag"], follow_up["mask"]) == (opened["tag"], second_mask), \
        (f"{what}: the second read sent tag {follow_up['tag']} mask {follow_up['mask']:#04x}, not a follow-up "
         f"of tag {opened['tag']}")
    await env.wait_until(lambda: follow_up["answer"] is not None, 4000, f"answer to the follow-up, {what}")
    await env.wait_cycles(16)
    r_channel.pause = False
    await env.drain(limit=20000)

    # the first read may fail, the second is served normally
    first_resp = int(first.data.resp)
    assert first_resp in (defs.RESP_OKAY, defs.RESP_SLVERR), f"{what}: first read answered {first_resp}"
    second_resp = int(second.data.resp)
    expected = defs.RESP_SLVERR if poisoned else defs.RESP_OKAY
    assert second_resp == expected, f"{what}: second read answered {second_resp}, expected {expected}"
    failed = [read for read in fresh if int(read.data.resp) != defs.RESP_OKAY]
    assert not failed, f"{what}: {len(failed)} reads of fresh lines failed after the link came back"
    env.check_link_quiet()
    dut._log.info(f"{what}: follow-up sent in cycle {follow_up['cycle']}, "
                  f"first read {'OKAY' if first_resp == defs.RESP_OKAY else 'SLVERR'}, "
                  f"{sum(int(read.data.resp) == defs.RESP_OKAY for read in others)} of {len(others)} others OKAY")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def follow_up_after_link_return(dut):
    """A read's answer arrives while its R is held, the host agent is reset and the link comes up again.
    A read of sectors the first did not ask for then follows up on its MSHR. Both complete: the first
    with OKAY and its data or SLVERR, the second normally (SLVERR only where the reset poisoned the line).
    Five shapes: the second read during or after the link-down walk, on another ID or the same one, and
    with other IDs' reads outstanding across the reset."""
    env = Loopback(dut, backpressure=0)
    await env.start()
    taps = LineRequests(env)
    for index, shape in enumerate(FOLLOW_UP_SHAPES):
        await follow_up_round(env, taps, index, shape)
        await env.wait_until(lambda: env.filter.trusted, 40000, "DeviceFlushDone after the host reset")
    await env.settle()
    env.finish("follow_up_after_link_return")
