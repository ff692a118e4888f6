"""Directed checks of register, counter, interrupt, ring and reset rules at the loopback top."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBurstType, AxiResp

from client_view import ClientView
from env import GPU_BASE_LINE, INJECT_INDEX, INJECT_PREDICATE, PRED_SEQUENCED, Loopback, scale
from ring import Ring, command, fence, page_flush
from test_corners import cpu_read, cpu_write, random_bytes
from test_errors import corrupt_until
from test_reads import line_address, random_read
from test_ring import PageReads, expect_stopped, restart, wait_trusted
from dv.model import defs, error_logs

TIMEOUT_US = 3000
SHADOW = 0x200
RING_LINE = GPU_BASE_LINE + 0x8000

LINK_COUNTERS = ("CNT_FLITS_TX", "CNT_SLOTS_TX", "CNT_DATA_TX", "CNT_FLITS_RX", "CNT_SLOTS_RX", "CNT_DATA_RX",
                 "CNT_CRC_ERR", "CNT_REPLAY", "CNT_IDLE_TX", "CNT_CYCLES")
GPU_COUNTERS = ("CNT_READS", "CNT_READS_MERGED", "CNT_FOLLOWUPS", "CNT_READ_REQS", "CNT_SECTORS_REQ",
                "CNT_SECTORS_RX", "CNT_SECTORS_DISCARDED", "CNT_WRITES")
CLIENT_COUNTERS = ("CNT_CLIENT_HITS", "CNT_CLIENT_MISSES", "CNT_SNOOPS", "CNT_WRITEBACKS")
DEVICE_COUNTERS = LINK_COUNTERS + GPU_COUNTERS + (
    "FILTER_VALID", "FILTER_HIGH", "CNT_RECALLS", "CNT_RECALLS_DONE", "RECALLS_IN_FLIGHT", "CNT_VICTIM_WAITS",
    "CNT_HOST_REQS", "CNT_HOST_PARKED")
HOST_COUNTERS = LINK_COUNTERS + CLIENT_COUNTERS + (
    "CNT_PROXY_READS", "CNT_PROXY_CLAIMS", "CNT_PROXY_WRITES", "CNT_RECALLS_RX", "CNT_RECALL_LINES",
    "HOST_RECALLS_IN_FLIGHT", "CNT_POISON")

DEVICE_OUTPUTS = ("s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
                  "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
                  "s_lookup_ready", "m_lookup_valid", "m_inval_valid", "dev_apb_pready", "device_tx_valid")
HOST_OUTPUTS = ("m_fab_req_valid", "m_fab_rsp_valid", "m_fab_dat_valid", "host_apb_pready", "host_tx_valid")


def slot_counts(sequenced_part):
    """Non-empty and data slots of a flit, from the slot kinds of its link word."""
    kinds = [(sequenced_part >> (8 + 3 * slot)) & 7 for slot in range(defs.SLOTS)]
    return sum(kind != defs.KIND_EMPTY for kind in kinds), sum(kind == defs.KIND_DATA for kind in kinds)


def flit_totals(keys):
    flits = len(keys)
    slots = sum(slot_counts(part)[0] for part, _ in keys)
    data = sum(slot_counts(part)[1] for part, _ in keys)
    return flits, slots, data


class QuietWatch:
    """Last cycle in which a sequenced flit was on any of the four PHY taps, and the cycles in which an
    agent out of reset offered no flit."""

    def __init__(self, env):
        self.env = env
        self.last = 0
        self.gaps = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            for side, tap in (("dev", "device_tx"), ("host", "host_tx")):
                if int(getattr(dut, f"{side}_rst_n").value) and not int(getattr(dut, f"{tap}_valid").value):
                    self.gaps.append((self.env.cycle, side))
            for tap in ("device_tx", "host_tx", "device_rx", "host_rx"):
                if int(getattr(dut, f"{tap}_valid").value):
                    word = (int(getattr(dut, f"{tap}_flit").value) >> 512) & ((1 << 64) - 1)
                    if (word >> 42) & 1:
                        self.last = self.env.cycle

    async def wait(self, cycles=120, limit=20000):
        await self.env.wait_until(lambda: self.env.cycle - self.last >= cycles, limit, f"{cycles} cycles of quiet link")


async def read_counters(regs, names, shadow=False):
    values = {}
    for name in names:
        offset = regs.offset(name) + (SHADOW if shadow else 0)
        values[name] = await Loopback.register(regs.apb, offset)
    return values


async def clear_counters(env, *regs_list):
    for regs in regs_list:
        await regs.write("CNT_CONTROL", regs.field("CNT_CLEAR", 2))


def compare(seen, expected, what):
    wrong = [f"{name} {seen[name]} (expected {value})" for name, value in expected.items() if seen[name] != value]
    assert not wrong, f"{what}: " + ", ".join(wrong)


def link_sums(env, base):
    """Flits, slots and data slots sent new and taken in order, each direction, since the marks in base."""
    sums = {}
    for direction in ("to_host", "to_device"):
        sent = env.tx_logs[direction].first_order[base[direction][0]:]
        taken = env.receivers[direction].accepted_keys[base[direction][1]:]
        sums[direction] = (flit_totals(sent), flit_totals(taken))
    return sums


def link_marks(env):
    return {direction: (len(env.tx_logs[direction].first_order), len(env.receivers[direction].accepted_keys))
            for direction in ("to_host", "to_device")}


async def mixed_traffic(env, lines, running):
    """Reads of `lines`, with a quarter of them followed by a write to a line past the first eight, until
    running["on"] is cleared."""
    rng = env.rng
    while running["on"]:
        random_read(env, rng, lines)
        if rng.random() < 0.25:
            line = rng.choice(lines[8:])
            env.write(line_address(line, rng.randrange(96)), bytes(rng.getrandbits(8) for _ in range(24)))
        await env.wait_cycles(rng.randint(1, 6))


async def timed_snapshot(env, data):
    """One CNT_CONTROL write on both agents at once, driven by hand; returns the cycle its access ended."""
    offset = env.dev_regs.offset("CNT_CONTROL")
    await RisingEdge(env.dut.clk)
    device = cocotb.start_soon(env.apb_access("dev_apb", offset, write=True, data=data))
    host = cocotb.start_soon(env.apb_access("host_apb", offset, write=True, data=data))
    for access in (device, host):
        _, error, waits = await access
        assert (error, waits) == (0, 0), f"CNT_CONTROL write: pslverr {error} after {waits} wait states"
    # The APB master drives pwrite only for its writes, so a read right after this access
    # would go out as a write unless the bus is put back to idle here
    for prefix in ("dev_apb", "host_apb"):
        for field in ("pwrite", "paddr", "pwdata"):
            getattr(env.dut, f"{prefix}_{field}").value = 0
    return env.cycle


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_counters_against_flits(dut):
    """Each agent's link counters equal what its PHY taps carried: new sequenced flits, their slots and data
    slots, resends not counted, the flits, slots and data slots a correct receiver took in order, and the
    flits its lane corrupted. Out of reset each agent offers a flit in every cycle."""
    env = Loopback(dut, transmit_logs=True)
    await env.start()
    quiet = QuietWatch(env)
    await wait_trusted(env)
    await quiet.wait()
    base = link_marks(env)
    corrupted = {direction: int(getattr(dut, f"{direction}_corrupted_count").value)
                 for direction in ("to_host", "to_device")}
    await clear_counters(env, env.dev_regs, env.host_regs)

    # mixed traffic, with two flits corrupted each way
    lines = env.cpu_lines(32, base=0x1200)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines[:8], think=40)
    running = {"on": True}

    task = cocotb.start_soon(mixed_traffic(env, lines, running))
    rng = env.rng
    for direction in ("to_host", "to_device", "to_host", "to_device"):
        await env.wait_cycles(rng.randint(100, 300))
        # a sequenced flit, since a lost idle flit starts no replay
        counter = getattr(dut, f"{direction}_corrupted_count")
        await ReadOnly()
        done = int(counter.value) + 1
        await RisingEdge(dut.clk)
        env.inject(direction, INJECT_PREDICATE, predicate=PRED_SEQUENCED, limit=done, bit=rng.randrange(512))
        await corrupt_until(env, direction, done)
    await env.wait_cycles(300)
    running["on"] = False
    await task
    await env.drain(limit=40000)
    await env.settle()
    await quiet.wait()

    sums = link_sums(env, base)
    device = await read_counters(env.dev_regs, LINK_COUNTERS)
    host = await read_counters(env.host_regs, LINK_COUNTERS)
    dut._log.info(f"device {device}; host {host}; resends {env.tx_logs['to_host'].resends} and "
                  f"{env.tx_logs['to_device'].resends}")
    for regs_values, tx_direction, rx_direction, name in ((device, "to_host", "to_device", "device"),
                                                          (host, "to_device", "to_host", "host")):
        (tx_flits, tx_slots, tx_data), _ = sums[tx_direction]
        _, (rx_flits, rx_slots, rx_data) = sums[rx_direction]
        errors = int(getattr(dut, f"{rx_direction}_corrupted_count").value) - corrupted[rx_direction]
        compare(regs_values, {"CNT_FLITS_TX": tx_flits, "CNT_SLOTS_TX": tx_slots, "CNT_DATA_TX": tx_data,
                              "CNT_FLITS_RX": rx_flits, "CNT_SLOTS_RX": rx_slots, "CNT_DATA_RX": rx_data,
                              "CNT_CRC_ERR": errors}, f"{name} link counters after traffic")
        assert regs_values["CNT_REPLAY"] > 0, f"{name}: CNT_REPLAY 0 after its peer saw a bad flit"
    assert device["CNT_FLITS_TX"] == host["CNT_FLITS_RX"] and host["CNT_FLITS_TX"] == device["CNT_FLITS_RX"]
    assert env.tx_logs["to_host"].resends and env.tx_logs["to_device"].resends, "no flit was resent"
    assert not quiet.gaps, f"m_phy_valid low out of reset (cycle, agent): {quiet.gaps[:8]}"
    env.check_link_quiet()
    env.finish("link_counters_against_flits")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def counter_snapshots(dut):
    """SNAPSHOT copies every counter and gauge of each build to its shadow: with the link quiet each shadow
    equals its counter. Over windows between snapshots under traffic, CNT_CYCLES counts every cycle, idle
    and new flits fill every cycle, and a CLEAR written with SNAPSHOT loses no cycle."""
    env = Loopback(dut, transmit_logs=True)
    await env.start()
    quiet = QuietWatch(env)
    await wait_trusted(env)
    lines = env.cpu_lines(32, base=0x1280)
    running = {"on": True}

    # shadows against counters with the link quiet
    task = cocotb.start_soon(mixed_traffic(env, lines, running))
    await env.wait_cycles(600)
    running["on"] = False
    await task
    await env.drain(limit=40000)
    await quiet.wait()
    snapshot = env.dev_regs.field("CNT_SNAPSHOT", 1)
    clear = env.dev_regs.field("CNT_CLEAR", 2)
    wrong = []
    for name, regs, counters in (("device", env.dev_regs, DEVICE_COUNTERS), ("host", env.host_regs, HOST_COUNTERS)):
        await regs.write("CNT_CONTROL", snapshot)
        shadows = await read_counters(regs, counters, shadow=True)
        live = await read_counters(regs, counters)
        for counter in counters:
            moving = counter in ("CNT_IDLE_TX", "CNT_CYCLES")
            if (not moving and shadows[counter] != live[counter]) or (moving and not 0 < shadows[counter] <= live[counter]):
                wrong.append(f"{name} {counter} shadow {shadows[counter]:#x}, counter {live[counter]:#x}")
        dut._log.info(f"{name} counters {live}; shadows {shadows}")
    assert not wrong, "shadows after SNAPSHOT with the link quiet: " + ", ".join(wrong)

    # windows between snapshots under traffic without errors
    running["on"] = True
    task = cocotb.start_soon(mixed_traffic(env, lines, running))
    rng = env.rng
    await env.wait_cycles(100)
    start = await timed_snapshot(env, clear)
    await env.wait_cycles(rng.randint(150, 250))
    first = await timed_snapshot(env, snapshot)
    shadows_first = [await read_counters(regs, LINK_COUNTERS, shadow=True) for regs in (env.dev_regs, env.host_regs)]
    await env.wait_cycles(rng.randint(150, 250))
    second = await timed_snapshot(env, snapshot | clear)
    shadows_second = [await read_counters(regs, LINK_COUNTERS, shadow=True) for regs in (env.dev_regs, env.host_regs)]
    await env.wait_cycles(rng.randint(150, 250))
    third = await timed_snapshot(env, snapshot)
    shadows_third = [await read_counters(regs, LINK_COUNTERS, shadow=True) for regs in (env.dev_regs, env.host_regs)]
    running["on"] = False
    await task
    await env.drain(limit=40000)
    assert not (env.tx_logs["to_host"].resends or env.tx_logs["to_device"].resends), "a flit was resent"
    for name, a, b, c in zip(("device", "host"), shadows_first, shadows_second, shadows_third):
        dut._log.info(f"{name}: cycles {a['CNT_CYCLES']} {b['CNT_CYCLES']} {c['CNT_CYCLES']} for windows "
                      f"{first - start} {second - start} {third - second}")
        offset = a["CNT_CYCLES"] - (first - start)
        assert abs(offset) <= 1, f"{name}: CNT_CYCLES {a['CNT_CYCLES']} over {first - start} cycles from CLEAR"
        assert b["CNT_CYCLES"] - a["CNT_CYCLES"] == second - first, \
            f"{name}: CNT_CYCLES grew {b['CNT_CYCLES'] - a['CNT_CYCLES']} in {second - first} cycles"
        assert b["CNT_CYCLES"] + c["CNT_CYCLES"] - (third - start) == offset, \
            (f"{name}: CNT_CYCLES {b['CNT_CYCLES']} before and {c['CNT_CYCLES']} after SNAPSHOT with CLEAR, over "
             f"{third - start} cycles")
        # Idle and new flits may be counted at different transmitter stages, so a window may
        # gain or lose a flit at each end
        for low, high, cycles in ((a, b, second - first), (None, c, third - second)):
            flits = high["CNT_IDLE_TX"] + high["CNT_FLITS_TX"]
            if low is not None:
                flits -= low["CNT_IDLE_TX"] + low["CNT_FLITS_TX"]
            assert abs(flits - cycles) <= 2, f"{name}: {flits} idle and new flits counted in {cycles} cycles"
    env.check_link_quiet()
    env.finish("counter_snapshots")


def count_link_packets(env, tally):
    """Count ReadSectors, their sectors and the sectors of ReadData as the link monitor sees them."""
    to_host = env.link.to_host
    to_device = env.link.to_device

    def on_host(cycle, packet):
        header = packet.header
        if header.opcode == defs.OP_READ_SECTORS:
            tally["read_reqs"] += 1
            tally["sectors_req"] += defs.popcount(header.mask)
        elif header.opcode == defs.OP_WRITE_SECTORS:
            tally["write_reqs"] += 1
        to_host(cycle, packet)

    def on_device(cycle, packet):
        if packet.header.opcode == defs.OP_READ_DATA:
            tally["sectors_rx"] += defs.popcount(packet.header.mask)
        to_device(cycle, packet)

    env.link.to_host = on_host
    env.link.to_device = on_device


def rejected_write(env, line, kind):
    data = bytes(env.rng.getrandbits(8) for _ in range(32))
    if kind == "fixed":
        return env.axi.init_write(line_address(line, 32), data, awid=env.new_id(), burst=AxiBurstType.FIXED, size=4)
    # 32 bytes from byte 112 run into the next line
    return env.axi.init_write(line_address(line, 112), data, awid=env.new_id(), size=4)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def gpu_counters_against_traffic(dut):
    """The device's GPU-side counters against the AXI and link traffic: rejected reads and writes count in
    CNT_READS and CNT_WRITES, get SLVERR and send nothing on the link; at a 128-byte granule lone one-sector
    reads discard seven sectors each; under merging reads every sector sent is asked and received, none is
    discarded at 16 bytes, and reads less merges equal requests less follow-ups."""
    env = Loopback(dut)
    await env.start()
    quiet = QuietWatch(env)
    tally = {"read_reqs": 0, "sectors_req": 0, "sectors_rx": 0, "write_reqs": 0}
    count_link_packets(env, tally)
    await wait_trusted(env)
    await quiet.wait()
    await clear_counters(env, env.dev_regs)

    # lone reads at 128 bytes, then rejected bursts and lone writes
    await env.set_granule(3)
    lines = env.cpu_lines(12, base=0x1400)
    for line in lines[:8]:
        env.read(line_address(line, 16 * env.rng.randrange(8)), 1, 4)
        await env.drain()
    rejected = []
    for line, kind in zip(lines[8:], ("fixed", "crossing", "fixed", "crossing")):
        rejected.append(rejected_write(env, line, kind))
        await env.drain()
    env.read(line_address(lines[8], 0), 2, 4, burst=defs.BURST_FIXED)
    env.read(line_address(lines[9], 96), 2, 5)
    await env.drain()
    for line in lines[:3]:
        env.write(line_address(line, 40), bytes(range(20)))
        await env.drain()
    # the lines of the rejected writes read back unchanged
    for line in lines[8:]:
        env.read(line_address(line), 2, 6)
        await env.drain()
    await quiet.wait()
    responses = [event.data.resp for event in rejected]
    assert responses == [AxiResp.SLVERR] * 4, f"rejected writes answered {responses}"
    assert tally["write_reqs"] == 3, f"{tally['write_reqs']} WriteSectors for 3 legal and 4 rejected writes"
    seen = await read_counters(env.dev_regs, GPU_COUNTERS)
    dut._log.info(f"lone accesses: {seen}; link {tally}")
    compare(seen, {"CNT_READS": 14, "CNT_WRITES": 7, "CNT_READ_REQS": 12, "CNT_SECTORS_REQ": 96,
                   "CNT_SECTORS_RX": 96, "CNT_SECTORS_DISCARDED": 8 * 7, "CNT_READS_MERGED": 0,
                   "CNT_FOLLOWUPS": 0}, "one access at a time")

    # merging reads at 16 bytes on few lines and IDs
    await env.set_granule(0)
    await clear_counters(env, env.dev_regs)
    for key in tally:
        tally[key] = 0
    reads_before = env.gpu.read_count
    rejected_before = env.gpu.rejected_reads
    lines = env.cpu_lines(6, base=0x1500)
    for _ in range(int(240 * scale())):
        random_read(env, env.rng, lines, arid=env.rng.randrange(4))
        if env.rng.random() < 0.4:
            await env.wait_cycles(env.rng.randint(1, 4))
    await env.drain()
    await quiet.wait()
    seen = await read_counters(env.dev_regs, GPU_COUNTERS)
    reads = env.gpu.read_count - reads_before
    legal = reads - (env.gpu.rejected_reads - rejected_before)
    dut._log.info(f"merging reads: {seen}; link {tally}; {reads} reads")
    compare(seen, {"CNT_READS": reads, "CNT_WRITES": 0, "CNT_READ_REQS": tally["read_reqs"],
                   "CNT_SECTORS_REQ": tally["sectors_req"], "CNT_SECTORS_RX": tally["sectors_req"],
                   "CNT_SECTORS_DISCARDED": 0}, "merging reads")
    assert tally["sectors_rx"] == tally["sectors_req"]
    assert seen["CNT_READS_MERGED"] > 0, "no read merged, so the check below proves nothing"
    opened = legal - seen["CNT_READS_MERGED"]
    first_requests = seen["CNT_READ_REQS"] - seen["CNT_FOLLOWUPS"]
    assert opened == first_requests, (f"{legal} reads less {seen['CNT_READS_MERGED']} merged opened {opened} MSHRs, "
                                      f"but {seen['CNT_READ_REQS']} requests less {seen['CNT_FOLLOWUPS']} "
                                      f"follow-ups are {first_requests}")
    env.check_link_quiet()
    env.finish("gpu_counters_against_traffic")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def client_counters_against_fabric(dut):
    """The host's client counters against the fabric: a lone full-line read of an absent line is one miss
    and one RdShared, reading it again is one hit, and CNT_SNOOPS and CNT_WRITEBACKS equal the snoops and
    WriteBacks on the fabric."""
    env = Loopback(dut)
    await env.start()
    quiet = QuietWatch(env)
    stats = env.home.stats
    await wait_trusted(env)
    await quiet.wait()
    await env.set_granule(3)
    await clear_counters(env, env.host_regs)
    shared_before = stats[f"req_op{defs.FAB_RD_SHARED}"]

    lines = env.cpu_lines(6, base=0x1600)
    for repeat in range(2):
        for line in lines:
            env.read(line_address(line, 16 * env.rng.randrange(8)), 1, 4)
            await env.drain()
    await env.settle()
    seen = await read_counters(env.host_regs, CLIENT_COUNTERS)
    dut._log.info(f"lone reads: {seen}")
    assert stats[f"req_op{defs.FAB_RD_SHARED}"] - shared_before == len(lines)
    compare(seen, {"CNT_CLIENT_HITS": len(lines), "CNT_CLIENT_MISSES": len(lines), "CNT_SNOOPS": 0,
                   "CNT_WRITEBACKS": 0}, "one read at a time")

    # dirty lines of one client set, loaded and stored by CPUs, so the client is snooped and evicts
    await clear_counters(env, env.host_regs)
    snoops_before = stats["snoops"]
    writebacks_before = stats[f"req_op{defs.FAB_WRITE_BACK}"]
    rng = env.rng
    lines = [env.cpu_lines(1, base=0x1700 + 4096 * i)[0] for i in range(12)]
    env.home.start_cpus(lines, operations=int(30 * scale()), store_lines=lines[:4], think=30, skip_gpu_writes=True)
    for _ in range(int(120 * scale())):
        line = rng.choice(lines)
        offset = 16 * rng.randrange(6)
        env.write(line_address(line, offset), bytes(rng.getrandbits(8) for _ in range(32)))
        if rng.random() < 0.3:
            env.read(line_address(rng.choice(lines), 16 * rng.randrange(8)), 1, 4)
        await env.wait_cycles(rng.randint(2, 10))
    await env.drain()
    await env.settle()
    await quiet.wait()
    seen = await read_counters(env.host_regs, CLIENT_COUNTERS)
    snoops = stats["snoops"] - snoops_before
    writebacks = stats[f"req_op{defs.FAB_WRITE_BACK}"] - writebacks_before
    dut._log.info(f"mixed: {seen}; home sent {snoops} snoops and took {writebacks} WriteBacks")
    assert snoops > 0 and writebacks > 0, "no snoop or no WriteBack, so the check proves nothing"
    compare(seen, {"CNT_SNOOPS": snoops, "CNT_WRITEBACKS": writebacks}, "snoops and evictions")
    env.check_link_quiet()
    env.finish("client_counters_against_fabric")


CLIENT_SETS = 512
HIT_REQUESTS = 300
HIT_CPU_RATE = 0.35


def gpu_write_shape(rng):
    """(first byte, length) of a GPU write inside one line, whole sectors or loose bytes."""
    if rng.random() < 0.4:
        first = rng.randrange(8)
        return 16 * first, 16 * rng.randint(1, min(3, 8 - first))
    start = rng.randrange(defs.LINE_BYTES)
    return start, rng.randint(1, min(40, defs.LINE_BYTES - start))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def client_hits_and_misses_per_request(dut):
    """GPU reads and writes of 17 lines, 11 of them in one client set, one at a time with CPU loads and stores
    between them: after each, CNT_CLIENT_HITS has moved by one for a read hit or a write hit (a write to a
    line held E or M whose partly written sectors are valid) and CNT_CLIENT_MISSES by one for a miss.

    Each request is predicted from what the client's fabric traffic showed it to hold. A request to a clean
    line that a miss of its full set may have dropped is taken as a miss if the client sent RdShared or
    RdUnique for it, and as a hit if not."""
    env = Loopback(dut)
    await env.start()
    await wait_trusted(env)
    await env.set_granule(0)
    view = ClientView(env, CLIENT_SETS)
    rng = env.rng
    first = env.cpu_lines(1, base=0x1900)[0]
    lines = [first + CLIENT_SETS * index for index in range(11)] + [first + 1 + index for index in range(6)]
    counters = ("CNT_CLIENT_HITS", "CNT_CLIENT_MISSES")
    await env.settle()
    await clear_counters(env, env.host_regs)
    before = await read_counters(env.host_regs, counters)

    outcomes = {"read_hit": 0, "write_hit": 0, "miss": 0}
    predicted = 0
    disagreements = []
    wrong = []
    wrong_kinds = {kind: 0 for kind in outcomes}
    for index in range(HIT_REQUESTS):

        # a CPU load or store first, now and then
        if rng.random() < HIT_CPU_RATE:
            cpu = rng.choice(env.home.cpus).name
            line = rng.choice(lines)
            if rng.random() < 0.5:
                await cpu_read(env, cpu, line)
            else:
                offset = rng.randrange(defs.LINE_BYTES - 16)
                await cpu_write(env, cpu, line, random_bytes(env, rng.randint(1, 16), offset))
            await env.settle()

        # one GPU request, predicted
        line = rng.choice(lines)
        view.start()
        if rng.random() < 0.5:
            sector = rng.randrange(8)
            count = rng.randint(1, min(2, 8 - sector)) if rng.random() < 0.7 else rng.randint(1, 8 - sector)
            mask = ((1 << count) - 1) << sector
            guess = view.predict_read(line, mask)
            env.read(line_address(line, 16 * sector), count, 4)
            write = False
            what = f"read of sectors {mask:#04x}"
        else:
            start, length = gpu_write_shape(rng)
            end = start + length
            mask = sum(1 << sector for sector in range(start // 16, (end + 15) // 16))
            partial = (mask & (1 << (start // 16)) if start % 16 else 0) | (
                mask & (1 << ((end - 1) // 16)) if end % 16 else 0)
            guess = view.predict_write(line, partial)
            env.write(line_address(line, start), bytes(rng.getrandbits(8) for _ in range(length)))
            write = True
            what = f"write of bytes {start} to {end - 1} (sectors {mask:#04x}, partial {partial:#04x})"
        state = view.line(line)
        held = f"line {line:#x} seen {state.present}, {'E/M' if state.exclusive else 'S/O'}, valid {state.low:#04x}"
        await env.drain()
        await env.settle()
        outcome = view.finish(line, mask, write)
        outcomes[outcome] += 1
        if guess is not None:
            predicted += 1
            if guess != outcome:
                disagreements.append(f"request {index}, {what} with {held}: predicted {guess}, the client "
                                     f"{'sent ' + str(view.requests) if outcome == 'miss' else 'sent nothing'}")

        # the counters, exactly one step
        after = await read_counters(env.host_regs, counters)
        moved = tuple(after[name] - before[name] for name in counters)
        if moved != ((0, 1) if outcome == "miss" else (1, 0)):
            wrong.append(f"request {index} at cycle {env.cycle}, {what} with {held}, a {outcome}: "
                         f"CNT_CLIENT_HITS +{moved[0]}, CNT_CLIENT_MISSES +{moved[1]}")
            wrong_kinds[outcome] += 1
        before = after

    dut._log.info(f"{HIT_REQUESTS} requests: {outcomes}, {predicted} predicted; counters wrong for "
                  f"{wrong_kinds}; CPU loads {sum(c.loads for c in env.home.cpus)} stores "
                  f"{sum(c.stores for c in env.home.cpus)}, home {dict(env.home.stats)}")
    assert not disagreements, (f"{len(disagreements)} requests went against the prediction: "
                               + "; ".join(disagreements[:4]))
    assert outcomes["write_hit"] and outcomes["read_hit"] and outcomes["miss"], f"a kind is missing: {outcomes}"
    assert not wrong, (f"the client counters moved wrongly for {wrong_kinds} of {outcomes}: "
                       + "; ".join(wrong[:4]))
    env.check_link_quiet()
    env.finish("client_hits_and_misses_per_request")


async def poll_status(env, regs, until, limit=4000):
    """Every STATUS value read until `until()` holds."""
    values = []
    for _ in range(limit):
        values.append(await regs.read("STATUS"))
        if until():
            return values
    raise AssertionError(f"condition not met after {limit} STATUS reads")


async def wait_irq(env, signal, level, limit, what):
    await env.wait_until(lambda: int(signal.value) == level, limit, what)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_status_and_interrupts(dut):
    """STATUS and the LINK_DOWN and LINK_ERROR interrupts of both agents: set after reset, LINK_ERROR by a
    bad flit at its receiver alone, LINK_DOWN by the peer's reset, irq following status and enable, and
    FILTER_TRUSTED kept through a host reset and cleared by a device reset until the flush."""
    env = Loopback(dut)
    await env.start()
    await wait_trusted(env)
    regs = {"dev": env.dev_regs, "host": env.host_regs}
    irq = {"dev": dut.dev_irq, "host": dut.host_irq}
    field = env.dev_regs.field
    link_up = field("STATUS_LINK_UP", 1)
    trusted = field("STATUS_FILTER_TRUSTED", 2)
    down = field("IRQ_LINK_DOWN", 1)
    error = field("IRQ_LINK_ERROR", 2)
    masks = {"dev": field("IRQ_DEVICE_MASK", 0x3F), "host": field("IRQ_HOST_MASK", 0x67)}

    # after reset
    for side in ("dev", "host"):
        status = await regs[side].read("STATUS")
        expected = link_up | (trusted if side == "dev" else 0)
        assert status == expected, f"{side} STATUS {status:#x} once up, expected {expected:#x}"
        pending = await regs[side].read("IRQ_STATUS")
        assert pending & down, f"{side} IRQ_STATUS {pending:#x} without LINK_DOWN after reset"
        assert not int(irq[side].value), f"{side} irq high with IRQ_ENABLE at reset value"
        await regs[side].write("IRQ_ENABLE", 0x7F)
        enabled = await regs[side].read("IRQ_ENABLE")
        assert enabled == masks[side], f"{side} IRQ_ENABLE {enabled:#x} after writing 0x7F"
        await wait_irq(env, irq[side], 1, 4, f"{side} irq with LINK_DOWN set and enabled")
        await regs[side].write("IRQ_STATUS", 0x7F)
        await wait_irq(env, irq[side], 0, 4, f"{side} irq after IRQ_STATUS was written ones")
        assert await regs[side].read("IRQ_STATUS") == 0

    # one bad flit towards each agent in turn
    lines = env.cpu_lines(16, base=0x1800)
    for direction, side, other in (("to_device", "dev", "host"), ("to_host", "host", "dev")):
        for line in lines:
            env.read(line_address(line), 2, 6)
        counter = getattr(dut, f"{direction}_corrupted_count")
        await ReadOnly()
        done = int(counter.value) + 1
        index = env.lane_flits[direction] + 4
        await RisingEdge(dut.clk)
        env.inject(direction, INJECT_INDEX, index=index, bit=env.rng.randrange(512))
        await corrupt_until(env, direction, done)
        await wait_irq(env, irq[side], 1, 40, f"{side} irq after a bad flit")
        await env.drain()
        pending = await regs[side].read("IRQ_STATUS")
        assert pending == error, f"{side} IRQ_STATUS {pending:#x} after one bad flit, expected LINK_ERROR"
        assert await regs[other].read("IRQ_STATUS") == 0, f"{other} IRQ_STATUS set by its peer's bad flit"
        assert not int(irq[other].value)
        await regs[side].write("IRQ_STATUS", error)
        await wait_irq(env, irq[side], 0, 4, f"{side} irq after LINK_ERROR was cleared")

    # host reset: the device's link goes down and comes back, its filter stays trusted
    for side, survivor in (("host", "dev"), ("dev", "host")):
        flit_up = {"seen": False}

        async def watch_up():
            await env.wait_cycles(4)
            await env.wait_link_up()
            flit_up["seen"] = True

        await FallingEdge(dut.clk)
        getattr(dut, f"{side}_rst_n").value = 0
        await env.wait_cycles(12)
        await FallingEdge(dut.clk)
        getattr(dut, f"{side}_rst_n").value = 1
        cocotb.start_soon(watch_up())
        values = await poll_status(env, regs[survivor], lambda: flit_up["seen"])
        await env.wait_cycles(40)
        values.append(await regs[survivor].read("STATUS"))
        ups = [bool(value & link_up) for value in values]
        assert not all(ups), f"{survivor} STATUS.LINK_UP never fell across the {side} reset ({len(values)} reads)"
        assert ups[-1], f"{survivor} STATUS.LINK_UP clear after bring-up"
        if survivor == "dev":
            assert all(value & trusted for value in values), "FILTER_TRUSTED fell across a host reset"
        await wait_irq(env, irq[survivor], 1, 40, f"{survivor} irq for LINK_DOWN after the {side} reset")
        pending = await regs[survivor].read("IRQ_STATUS")
        assert pending == down, f"{survivor} IRQ_STATUS {pending:#x} after the {side} reset"
        await regs[survivor].write("IRQ_STATUS", down)
        # the reset agent comes up with LINK_DOWN set and nothing enabled
        assert await regs[side].read("IRQ_ENABLE") == 0
        pending = await regs[side].read("IRQ_STATUS")
        assert pending & down, f"{side} IRQ_STATUS {pending:#x} without LINK_DOWN after its reset"
        if side == "dev":
            status = await regs["dev"].read("STATUS")
            if not env.filter.trusted:
                assert not status & trusted, "FILTER_TRUSTED set before DeviceFlushDone"
            await wait_trusted(env)
        await regs[side].write("IRQ_STATUS", 0x7F)
        await regs[side].write("IRQ_ENABLE", 0x7F)
    # lines the client never held, since a host reset poisons those it owned
    for line in env.cpu_lines(16, base=0x1880):
        env.read(line_address(line), 2, 6)
    await env.drain()
    assert env.failed_reads() == 0
    env.finish("link_status_and_interrupts")


RESERVED = [
    ("opcode 0", command(0)),
    ("PAGE_FLUSH SIZE 2", page_flush(line_address(RING_LINE - 0x4000), size=2, irq=False)),
    ("PAGE_FLUSH SIZE 3", page_flush(line_address(RING_LINE - 0x4000), size=3, irq=False)),
    ("SIZE in a FENCE", command(defs.CMD_FENCE, size=1)),
    ("ADDR in a FENCE", command(defs.CMD_FENCE, address=0x1000)),
    ("LIMIT in a FENCE", command(defs.CMD_FENCE, limit=0x2000)),
    ("LIMIT in a PAGE_FLUSH", command(defs.CMD_PAGE_FLUSH, address=line_address(RING_LINE - 0x4000),
                                      limit=line_address(RING_LINE))),
    ("SIZE in a FILTER_DRAIN", command(defs.CMD_FILTER_DRAIN, address=line_address(GPU_BASE_LINE),
                                       limit=line_address(GPU_BASE_LINE + 64), size=1)),
    ("reserved bit beside IRQ", command(defs.CMD_FENCE, reserved=1 << 9)),
]


async def start_ring(env, log_size=3):
    await wait_trusted(env)
    ring = Ring(env, RING_LINE, log_size)
    await ring.setup()
    return ring


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ring_reserved_fields(dut):
    """A field that the opcode does not use, SIZE 2 or 3, opcode 0 and a reserved bit of the flag byte each
    stop the ring with cause 1; writing ENABLE again leaves it stopped, and only RESTART runs on."""
    env = Loopback(dut)
    await env.start()
    ring = await start_ring(env)
    for name, data in RESERVED:
        index = ring.tail
        await ring.post(data, fence(irq=False))
        await expect_stopped(env, ring, index, defs.RING_ERR_MALFORMED)
        dut._log.info(f"{name}: stopped at {index}")
        await ring.clear_irq()
        for control in (ring.enable_bit, 0, ring.enable_bit):
            await ring.regs.write("RING_CONTROL", control)
        await env.wait_cycles(100)
        control = await ring.regs.read("RING_CONTROL")
        assert control & ring.stopped_bit, f"{name}: RING_CONTROL {control:#x}, STOPPED cleared without RESTART"
        assert await ring.done_index() == index % ring.size, f"{name}: the ring ran on without RESTART"
        await ring.store(index, fence(irq=False))
        await restart(env, ring)
        await ring.wait_done(index + 2)
    env.coverage.ring_event("malformed")
    env.finish("ring_reserved_fields")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ring_enable_cleared_while_running(dut):
    """ENABLE cleared while a PAGE_FLUSH waits on reads: the flush completes, nothing after it runs, base and
    size writes are refused while the ring is busy, and enabling again runs on from RING_DONE. Once the ring
    is idle, a RING_SIZE write clears the three indices and a size outside 1 to 16 changes nothing."""
    env = Loopback(dut, ddr_latency=400)
    await env.start()
    ring = await start_ring(env, log_size=3)
    busy_bit = ring.regs.field("STATUS_RING_BUSY", 4)
    page_line = env.cpu_lines(1, base=0x2000)[0]
    reads = PageReads(env, page_line, defs.CMD_SIZE_4K)
    await env.wait_cycles(300)
    await ring.post(page_flush(line_address(page_line), irq=False), fence(irq=False), fence(irq=False))
    for _ in range(4000):
        head = await ring.regs.read("RING_HEAD")
        done = await ring.done_index()
        if head != done:
            break
    else:
        raise AssertionError("the flush never started")
    assert done == 0, f"RING_DONE {done} before the flush completed"
    await ring.regs.write("RING_CONTROL", 0)
    status = await ring.regs.read("STATUS")
    base_lo = await ring.regs.read("RING_BASE_LO")
    await ring.regs.write("RING_BASE_LO", base_lo ^ 0x1000)
    await ring.regs.write("RING_SIZE", 5)
    assert status & busy_bit, f"STATUS {status:#x} without RING_BUSY while the flush runs"
    assert await ring.regs.read("RING_BASE_LO") == base_lo, "RING_BASE_LO written while the ring was busy"
    assert await ring.regs.read("RING_SIZE") == 3, "RING_SIZE written while the ring was busy"
    await env.wait_cycles(200)
    reads.running = False
    await reads.task
    await env.drain(limit=40000)
    await env.wait_cycles(400)
    idle = [await ring.regs.read(name) & 0xFFFF for name in ("RING_HEAD", "RING_DONE")]
    status = await ring.regs.read("STATUS")
    assert idle == [1, 1], f"RING_HEAD, RING_DONE {idle} with ENABLE cleared during the flush, expected 1, 1"
    assert not status & busy_bit, f"STATUS {status:#x}: RING_BUSY with the ring stopped by ENABLE"
    await ring.regs.write("RING_CONTROL", ring.enable_bit)
    await ring.wait_done(3)
    assert await ring.regs.read("RING_HEAD") & 0xFFFF == 3

    # size writes once idle
    await ring.regs.write("RING_CONTROL", 0)
    for _ in range(200):
        if not await ring.regs.read("STATUS") & busy_bit:
            break
    for value in (0, 17):
        await ring.regs.write("RING_SIZE", value)
        assert await ring.regs.read("RING_SIZE") == 3, f"RING_SIZE {value} was taken"
    assert [await ring.regs.read(name) & 0xFFFF for name in ("RING_HEAD", "RING_DONE", "RING_TAIL")] == [3, 3, 3]
    await ring.regs.write("RING_SIZE", 3)
    indices = [await ring.regs.read(name) & 0xFFFF for name in ("RING_HEAD", "RING_DONE", "RING_TAIL")]
    assert indices == [0, 0, 0], f"RING_HEAD, RING_DONE, RING_TAIL {indices} after a RING_SIZE write while idle"
    ring.tail = 0
    await ring.regs.write("RING_CONTROL", ring.enable_bit)
    await ring.post(fence(irq=False))
    await ring.wait_done(1)
    env.finish("ring_enable_cleared_while_running")


async def watch_outputs(env, rst, names, seen):
    """Every named output that is high while `rst` is low, with the clock edges seen in reset so far."""
    dut = env.dut
    edges = 0
    while True:
        await ReadOnly()
        if not int(rst.value):
            for name in names:
                if int(getattr(dut, name).value):
                    seen.add((edges, name))
        await FallingEdge(dut.clk)
        edges += 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def outputs_low_in_reset(dut):
    """Each agent reset in the middle of GPU, CPU and host-request traffic: every ready and valid output of
    that agent, its APB pready and its PHY valid are low in every cycle while its reset is held."""
    env = Loopback(dut)
    await env.start()
    await wait_trusted(env)
    cpu = env.cpu_lines(24, base=0x1900)
    gpu = env.gpu_lines(32, base=0x400)
    env.home.start_cpus(cpu + gpu, operations=int(200 * scale()), store_lines=cpu[:6] + gpu[:6], think=10)
    env.l1.lookup_rate = 0.5
    running = {"on": True}
    high = {}

    async def traffic():
        rng = env.rng
        while running["on"]:
            random_read(env, rng, cpu)
            if rng.random() < 0.3:
                env.write(line_address(rng.choice(cpu), 16 * rng.randrange(4)), bytes(48))
            await env.wait_cycles(rng.randint(1, 3))

    for side, names in (("dev", DEVICE_OUTPUTS), ("host", HOST_OUTPUTS)):
        task = cocotb.start_soon(traffic())
        await env.wait_cycles(400)
        rst = getattr(dut, f"{side}_rst_n")
        seen = set()
        await FallingEdge(dut.clk)
        rst.value = 0
        if side == "dev":
            env.gpu.device_reset()
        env.gpu.link_disrupted()
        watch = cocotb.start_soon(watch_outputs(env, rst, names, seen))
        await env.wait_cycles(24)
        await FallingEdge(dut.clk)
        rst.value = 1
        watch.cancel()
        running["on"] = False
        await task
        running["on"] = True
        if seen:
            high[side] = sorted(seen)
        await env.wait_link_up()
        await env.drain(limit=60000)
    running["on"] = False
    env.l1.lookup_rate = 0.05
    await env.settle(limit=80000)
    env.finish("outputs_low_in_reset")
    assert not high, "outputs high in reset, as (clock edges in reset, output): " + "; ".join(
        f"{side} {values[:16]}" for side, values in high.items())




class MemoryPortWatch:
    """Every burst the device offers on its GPU memory master, checked against the two users' shapes."""

    def __init__(self, env):
        self.env = env
        self.faults = []
        self.counts = {"handler_reads": 0, "handler_writes": 0, "fetches": 0}
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.dev_rst_n.value):
                continue
            for channel in ("ar", "aw"):
                if int(getattr(dut, f"m_axi_{channel}valid").value) and int(getattr(dut, f"m_axi_{channel}ready").value):
                    fields = [int(getattr(dut, f"m_axi_{channel}{name}").value)
                              for name in ("id", "addr", "len", "size", "burst")]
                    self.check(channel, *fields)

    def check(self, channel, ident, address, length, size, burst):
        what = f"cycle {self.env.cycle}: {channel.upper()} ID {ident:#x} addr {address:#x} len {length} size {size}"
        if ident < defs.MEM_ID_MAINT:
            self.counts["handler_reads" if channel == "ar" else "handler_writes"] += 1
            if (length, size, burst, address % defs.LINE_BYTES) != (1, 6, defs.BURST_INCR, 0):
                self.faults.append(f"{what} burst {burst}: not a full-line INCR burst of two beats")
        elif channel == "aw":
            self.faults.append(f"{what}: a write with a maintenance ID")
        else:
            self.counts["fetches"] += 1
            if (length, size, address % defs.AXI_DATA_BYTES) != (0, 6, 0):
                self.faults.append(f"{what}: not a single aligned 64-byte beat")


class CreditWatch:
    """The credits the home holds on each inbound channel of the host agent never pass its buffer."""

    def __init__(self, env, limit=16):
        self.env = env
        self.limit = limit
        self.peak = {name: 0 for name in ("snp", "rsp", "dat", "req")}
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            for name, held in self.env.fabric.credits.items():
                self.peak[name] = max(self.peak[name], held)
                assert held <= self.limit, f"cycle {self.env.cycle}: the host agent gave {held} {name} credits"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fabric_credits_and_memory_bursts(dut):
    """The host agent returns exactly 16 credits on s_fab_snp, s_fab_rsp, s_fab_dat and s_fab_req after
    reset and after a host reset, and every one freed later; on m_axi the handler issues only full-line
    INCR bursts of two beats below ID 0x80, and the maintenance engine only single 64-byte reads from 0x80."""
    env = Loopback(dut)
    await env.start()
    bursts = MemoryPortWatch(env)
    credits = CreditWatch(env)
    await wait_trusted(env)
    await env.wait_cycles(100)
    assert env.fabric.credits == {"snp": 16, "rsp": 16, "dat": 16, "req": 16}, \
        f"credits held by the home after bring-up {env.fabric.credits}"

    cpu = env.cpu_lines(16, base=0x1A00)
    gpu = env.gpu_lines(48, base=0x600)
    ring = Ring(env, RING_LINE, 3)
    await ring.setup(irq_enable=False)
    for round_index in range(2):
        env.home.start_cpus(cpu + gpu, operations=int(60 * scale()), store_lines=cpu[:4] + gpu[:16], think=8)
        env.l1.lookup_rate = 0.3
        for _ in range(int(80 * scale())):
            random_read(env, env.rng, cpu)
            if env.rng.random() < 0.2:
                env.write(line_address(env.rng.choice(cpu), 32), bytes(range(32)))
            await env.wait_cycles(env.rng.randint(1, 8))
        await ring.post(fence(irq=False), page_flush(line_address(cpu[0] & ~31), irq=False), fence(irq=False))
        await ring.wait_done(ring.tail)
        env.l1.lookup_rate = 0.05
        await env.drain(limit=40000)
        await env.settle(limit=80000)
        await env.wait_cycles(200)
        assert env.fabric.credits == {"snp": 16, "rsp": 16, "dat": 16, "req": 16}, \
            f"round {round_index}: credits held by the home once idle {env.fabric.credits}"
        if round_index:
            break
        # a host reset; the home then holds no credit until the agent returns them
        await FallingEdge(dut.clk)
        dut.host_rst_n.value = 0
        env.gpu.link_disrupted()
        await env.wait_cycles(12)
        await FallingEdge(dut.clk)
        dut.host_rst_n.value = 1
        await env.wait_link_up()
        await env.wait_cycles(100)
        assert env.fabric.credits == {"snp": 16, "rsp": 16, "dat": 16, "req": 16}, \
            f"credits held by the home after the host reset {env.fabric.credits}"
        cpu = env.cpu_lines(16, base=0x1A40)
    dut._log.info(f"m_axi {bursts.counts}, peak credits {credits.peak}; {env.summary()}")
    assert not bursts.faults, f"{len(bursts.faults)} bursts out of shape: {bursts.faults[:4]}"
    assert all(bursts.counts.values()), f"a kind of m_axi burst never ran: {bursts.counts}"
    env.finish("fabric_credits_and_memory_bursts")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ring_fetch_waits_for_trusted_filter(dut):
    """A device reset disables the ring and clears its indices. A ring set up and given three commands at
    once after the reset, with its line dirty in a CPU cache, fetches nothing until DeviceFlushDone has
    reached the device, and then runs the commands the CPU stored."""
    env = Loopback(dut)
    await env.start()
    ring = await start_ring(env, log_size=3)
    await ring.post(fence(irq=False))
    await ring.wait_done(1)
    for index in range(3):
        await ring.store(index, fence(irq=False))

    fetches = []
    trusted = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if env.filter.trusted and not trusted:
                trusted.append(env.cycle)
            if int(dut.dev_rst_n.value) and int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                if int(dut.m_axi_arid.value) >= defs.MEM_ID_MAINT:
                    fetches.append(env.cycle)

    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 0
    env.gpu.device_reset()
    env.gpu.link_disrupted()
    await env.wait_cycles(12)
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 1
    cocotb.start_soon(watch())
    control = await ring.regs.read("RING_CONTROL")
    indices = [await ring.regs.read(name) & 0xFFFF for name in ("RING_HEAD", "RING_DONE", "RING_TAIL")]
    assert (control, indices) == (0, [0, 0, 0]), \
        f"after a device reset RING_CONTROL {control:#x} and RING_HEAD, RING_DONE, RING_TAIL {indices}"
    await ring.setup(irq_enable=False)
    await ring.regs.write("RING_TAIL", 3)
    ring.tail = 3
    posted = env.cycle
    assert not env.filter.trusted, "DeviceFlushDone reached the device before the ring was set up"
    await ring.wait_done(3, limit=30000)
    dut._log.info(f"ring posted at {posted}, filter trusted at {trusted}, fetches at {fetches}")
    assert trusted and fetches, "no DeviceFlushDone or no fetch seen"
    assert fetches[0] > trusted[0], \
        f"command fetch at cycle {fetches[0]} before DeviceFlushDone reached the device at {trusted[0]}"
    assert not await ring.regs.read("RING_CONTROL") & ring.stopped_bit
    env.finish("ring_fetch_waits_for_trusted_filter")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_interrupts(dut):
    """A GPU memory error on a CPU read of GPU memory sets MEMORY_ERROR in both agents, with each memory log
    holding the line, and an error Comp with POISON after a host reset sets the host's POISON bit; each
    raises irq once enabled."""
    env = Loopback(dut)
    await env.start()
    await wait_trusted(env)
    field = env.dev_regs.field
    memory_bit = field("IRQ_MEMORY_ERROR", 1 << 5)
    poison_bit = field("IRQ_POISON", 1 << 6)
    for regs in (env.dev_regs, env.host_regs):
        await regs.write("IRQ_STATUS", 0x7F)

    # a failed GDDR read under a CPU load of GPU memory
    line = env.gpu_lines(1, base=0x700)[0]
    env.gddr.error_lines.add(line)
    result = []
    done = env.home.cpu_read("cpu0", line, result)
    # the CPU retries a failed load, so the line fails once only
    await env.wait_until(lambda: env.home.stats["cpu_reads_failed"], 10000, "the failed CPU load")
    env.gddr.error_lines.discard(line)
    await env.wait_until(lambda: done.fired, 10000, "the CPU load once GDDR answers")
    await env.wait_cycles(50)
    for name, regs, apb, signal in (("device", env.dev_regs, env.dev_apb, dut.dev_irq),
                                    ("host", env.host_regs, env.host_apb, dut.host_irq)):
        pending = await regs.read("IRQ_STATUS")
        assert pending == memory_bit, f"{name} IRQ_STATUS {pending:#x} after a GPU memory error"
        assert not int(signal.value), f"{name} irq high with nothing enabled"
        await regs.write("IRQ_ENABLE", memory_bit)
        await wait_irq(env, signal, 1, 4, f"{name} irq with MEMORY_ERROR enabled")
        await error_logs.check_log(apb, error_logs.MEMORY, defs.ERR_SLVERR, line, 0, f"{name} memory log")
        await regs.write("IRQ_STATUS", memory_bit)
        await wait_irq(env, signal, 0, 4, f"{name} irq after MEMORY_ERROR was cleared")

    # a line the client owns, lost in a host reset, then read by the GPU
    cpu_line = env.cpu_lines(1, base=0x1B00)[0]
    env.write(line_address(cpu_line, 8), bytes(range(40)))
    await env.drain()
    await FallingEdge(dut.clk)
    dut.host_rst_n.value = 0
    env.gpu.link_disrupted()
    await env.wait_cycles(12)
    await FallingEdge(dut.clk)
    dut.host_rst_n.value = 1
    await env.wait_link_up()
    await env.host_regs.write("IRQ_STATUS", 0x7F)
    assert env.memory.order(cpu_line).poisoned, "the home did not poison the line the client owned"
    env.read(line_address(cpu_line), 2, 6)
    await env.drain()
    await env.wait_cycles(20)
    pending = await env.host_regs.read("IRQ_STATUS")
    assert pending == poison_bit, f"host IRQ_STATUS {pending:#x} after an error Comp with POISON"
    await env.host_regs.write("IRQ_ENABLE", poison_bit)
    await wait_irq(env, dut.host_irq, 1, 4, "host irq with POISON enabled")
    await error_logs.check_log(env.host_apb, error_logs.POISON, defs.ERR_POISON, cpu_line, 0, "host poison log")
    assert await env.dev_regs.read("IRQ_STATUS") & (memory_bit | poison_bit) == 0
    env.finish("error_interrupts")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def lookups_beside_host_requests(dut):
    """With lookups offered in every cycle and CPU loads and stores of GPU memory in regions that never fill a
    set, the filter takes a lookup in every cycle but at most two per host request, and none is refused
    while no host request runs."""
    env = Loopback(dut)
    await env.start()
    await wait_trusted(env)
    await clear_counters(env, env.dev_regs)
    refused = []
    offered = {"count": 0}
    running = {"on": True}

    async def watch():
        while running["on"]:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.dev_rst_n.value) and int(dut.s_lookup_valid.value):
                offered["count"] += 1
                if not int(dut.s_lookup_ready.value):
                    refused.append(env.cycle)

    # lookups alone
    env.l1.lookup_rate = 1.0
    cocotb.start_soon(watch())
    await env.wait_cycles(400)
    assert not refused, f"lookups refused with no host request: cycles {refused[:8]}"
    assert offered["count"] > 300

    # one CPU access of GPU memory every 10 to 20 cycles, one line per region and set
    lines = [GPU_BASE_LINE + 0x4000 + defs.REGION_LINES * index for index in range(int(48 * scale()))]
    events = []
    for index, line in enumerate(lines):
        cpu = env.home.cpus[index % 4].name
        if index % 3 == 2:
            events.append(env.home.cpu_write(cpu, line, {env.rng.randrange(128): index & 0xFF}))
        else:
            events.append(env.home.cpu_read(cpu, line, []))
        await env.wait_cycles(env.rng.randint(10, 20))
    await env.wait_until(lambda: all(event.fired for event in events), 20000, "the CPU accesses")
    for line in lines[2::3]:
        events.append(env.home.cpu_flush("cpu0", line))
    await env.wait_cycles(400)
    running["on"] = False
    env.l1.lookup_rate = 0.05
    await env.settle()
    host_requests = await env.dev_regs.read("CNT_HOST_REQS")
    recalls = await env.dev_regs.read("CNT_RECALLS")
    dut._log.info(f"{offered['count']} lookups offered, {len(refused)} refused, {host_requests} host requests, "
                  f"{recalls} recalls")
    assert recalls == 0, "a recall ran, so the bound below does not hold"
    assert host_requests >= len(lines), f"only {host_requests} host requests"
    assert len(refused) <= 2 * host_requests, \
        f"{len(refused)} lookup cycles refused for {host_requests} host requests"
    env.finish("lookups_beside_host_requests")
