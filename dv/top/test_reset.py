"""Reset of each agent alone in mid-traffic, and an access in the first cycle after each reset."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiResp

from env import INJECT_OFF, INJECT_RATE, Loopback, scale
from dv.model import defs
from dv.model.flit import Flit, Header, PacketAssembler
from test_reads import random_read

TIMEOUT_US = 3000
RESET_CYCLES = 12


async def traffic(env, lines, count, ids=None):
    rng = env.rng
    for _ in range(count):
        random_read(env, rng, lines, arid=rng.choice(ids) if ids else None)
        if rng.random() < 0.1:
            line = rng.choice(lines[8:])
            env.write((line << defs.LINE_SHIFT) + rng.randrange(96), bytes(rng.getrandbits(8) for _ in range(8)),
                      arid=rng.choice(ids) if ids else None)
        await env.wait_cycles(rng.randint(1, 4))


def queue_first_cycle_read(env, line):
    """Queue an AR while the device is in reset, so the master offers it as reset ends."""
    return env.read(line << defs.LINE_SHIFT, 1, 4)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_reset_in_traffic(dut):
    """The host agent is reset under read traffic. Reads on the link get SLVERR, later ones succeed."""
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(32, base=0xC00)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines[:8], think=60)
    cocotb.start_soon(traffic(env, lines, int(200 * scale())))
    await env.wait_cycles(400)
    await FallingEdge(dut.clk)
    env.gpu.link_disrupted()
    dut.host_rst_n.value = 0
    env.coverage.event("host_reset_in_traffic")
    await env.wait_cycles(RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.host_rst_n.value = 1
    await RisingEdge(dut.clk)
    # first cycle after the host reset: the fabric returns its first credit now
    env.coverage.event("access_first_cycle_after_host_reset")
    await env.wait_link_up()
    await env.drain(limit=40000)
    dut._log.info(f"after host reset: {env.summary()}")
    assert env.gpu.slverr_reads + env.gpu.slverr_writes > 0, "no transaction failed across the host reset"
    env.coverage.event("read_slverr_link_down")
    # traffic after bring-up must succeed
    # traffic after bring-up must succeed, except on lines the home poisoned
    clean = [line for line in lines if not env.memory.order(line).poisoned]
    before = env.failed_reads()
    for _ in range(int(60 * scale())):
        random_read(env, env.rng, clean)
    await env.drain()
    assert env.failed_reads() == before, "SLVERR after the link came back up"
    env.finish("host_reset_in_traffic")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_in_traffic(dut):
    """The device agent is reset under traffic, and an AR waits in its first cycle out of reset."""
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(32, base=0xD00)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines[:8], think=60)
    task = cocotb.start_soon(traffic(env, lines, int(150 * scale())))
    await env.wait_cycles(300)
    task.cancel()
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 0
    env.gpu.device_reset()
    env.gpu.link_disrupted()
    env.coverage.event("device_reset_in_traffic")
    await env.wait_cycles(RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 1
    await RisingEdge(dut.clk)
    # the master offers this AR from the first cycles out of reset; the monitor checks its answer
    queue_first_cycle_read(env, lines[0])
    env.coverage.event("access_first_cycle_after_device_reset")
    await env.wait_link_up()
    await env.drain(limit=40000)
    before = env.failed_reads()
    for _ in range(int(80 * scale())):
        random_read(env, env.rng, lines)
    await env.drain()
    dut._log.info(f"after device reset: {env.summary()}")
    assert env.failed_reads() == before, "SLVERR after the link came back up"
    env.finish("device_reset_in_traffic")


def quiet_channels(env, channels):
    """Take the random pauses off these master channels, so a queued beat goes out on the next edge."""
    for channel in channels:
        channel.set_pause_generator(None)
        # the driver keeps the last pause it drew, which may be a pause
        channel.pause = False


async def first_cycle_probe(env, names):
    """Sample the named valid inputs in the cycle that starts now."""
    await ReadOnly()
    return {name: int(getattr(env.dut, name).value) for name in names}


def device_link_up_watch(env, state):
    """Note the first cycle in which the device sends a flit other than INIT."""
    async def watch():
        dut = env.dut
        while state.get("up") is None:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.dev_rst_n.value) and int(dut.device_tx_valid.value):
                flit = Flit.decode(int(dut.device_tx_flit.value))
                if not flit.word.init:
                    state["up"] = env.cycle
    return cocotb.start_soon(watch())


def note_handshakes(env, state):
    """Note the cycle of the first AR and AW handshakes after the reset ends."""
    async def watch():
        dut = env.dut
        while "ar" not in state or "aw" not in state:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if "ar" not in state and int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
                state["ar"] = env.cycle
            if "aw" not in state and int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
                state["aw"] = env.cycle
    return cocotb.start_soon(watch())


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_first_cycle_access(dut):
    """Device agent reset in traffic; in its first cycle out of reset an AR, an AW, an APB read and a lookup.

    The read is accepted while the link is still down, so it must get SLVERR
    without using the link. The write is held until the link is up and must
    complete with OKAY. The APB read returns the device ID with no wait state,
    and the lookup, asked while the filter is untrusted, answers host-held.
    """
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(32, base=0xE00)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines[:8], think=60)
    task = cocotb.start_soon(traffic(env, lines, int(150 * scale())))
    await env.wait_cycles(300)
    task.cancel()
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 0
    env.gpu.device_reset()
    env.gpu.link_disrupted()
    env.coverage.event("device_reset_in_traffic")
    await env.wait_cycles(2)
    quiet_channels(env, (env.axi.read_if.ar_channel, env.axi.write_if.aw_channel, env.axi.write_if.w_channel))
    # queued in reset, so the master offers both on the first edge after it
    read = cocotb.start_soon(env.axi.read(lines[9] << defs.LINE_SHIFT, 16, arid=env.new_id(), size=4))
    data = bytes(env.rng.getrandbits(8) for _ in range(24))
    write = cocotb.start_soon(env.axi.write((lines[10] << defs.LINE_SHIFT) + 8, data, awid=env.new_id(), size=6))
    # the L1 models offer a lookup from the first cycle on
    env.l1.lookup_rate = 1.0
    lookups = env.l1.lookups
    await env.wait_cycles(RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 1
    link = {}
    handshakes = {}
    device_link_up_watch(env, link)
    note_handshakes(env, handshakes)
    await RisingEdge(dut.clk)
    reset_end = env.cycle
    apb = cocotb.start_soon(env.apb_access("dev_apb", defs.REG_ID))
    offered = await first_cycle_probe(env, ("s_axi_arvalid", "s_axi_awvalid", "dev_apb_psel"))
    await FallingEdge(dut.clk)
    offered.update(await first_cycle_probe(env, ("s_lookup_valid",)))
    assert all(offered.values()), f"not all offered in the first cycle after the device reset: {offered}"
    env.coverage.event("access_first_cycle_after_device_reset")
    value, error, waits = await apb
    assert (value, error, waits) == (defs.ID_DEVICE, 0, 0), \
        f"APB read of ID in the first cycle: {value:#x} pslverr {error} after {waits} wait states"
    await env.wait_cycles(20)
    env.l1.lookup_rate = 0.05
    assert env.l1.lookups > lookups, "no lookup was answered after the device reset"
    await env.wait_link_up()
    read_resp = (await read).resp
    write_resp = (await write).resp
    dut._log.info(f"reset ended at cycle {reset_end}; AR taken at {handshakes.get('ar')}, AW at "
                  f"{handshakes.get('aw')}, device link up at {link.get('up')}")
    assert link.get("up") is not None
    if handshakes["ar"] < link["up"] - 2:
        assert read_resp == AxiResp.SLVERR, f"read accepted with the link down answered {read_resp}"
    assert write_resp == AxiResp.OKAY, f"write accepted with the link down answered {write_resp}"
    await env.drain(limit=40000)
    # the held write is visible, and later traffic succeeds
    before = env.failed_reads()
    env.read(lines[10] << defs.LINE_SHIFT, 1, 4)
    for _ in range(int(60 * scale())):
        random_read(env, env.rng, lines)
    await env.drain()
    dut._log.info(f"after device reset: {env.summary()}")
    assert env.failed_reads() == before, "SLVERR after the link came back up"
    env.check_link_quiet()
    env.finish("device_reset_first_cycle_access")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_reset_first_cycle_access(dut):
    """Host agent reset in traffic; in its first cycle out of reset a host APB read, fabric credits and a GPU AR.

    The APB read returns the host ID with no wait state. The fabric port
    checks that the agent never sends a beat beyond its credits. The GPU read may
    succeed or fail, since the device learns of the reset only from the
    host's INIT flits, and reads after bring-up must succeed.
    """
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(32, base=0xF00)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines[:8], think=60)
    task = cocotb.start_soon(traffic(env, lines, int(150 * scale())))
    await env.wait_cycles(300)
    await FallingEdge(dut.clk)
    env.gpu.link_disrupted()
    dut.host_rst_n.value = 0
    env.coverage.event("host_reset_in_traffic")
    await env.wait_cycles(2)
    task.cancel()
    quiet_channels(env, (env.axi.read_if.ar_channel,))
    for _ in range(200):
        if env.axi.read_if.ar_channel.empty():
            break
        await env.wait_cycles(1)
    # the fabric returns credits from the first cycle on
    env.fabric.hold_rate = 0.0
    await env.wait_cycles(RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.host_rst_n.value = 1
    read = cocotb.start_soon(env.axi.read(lines[12] << defs.LINE_SHIFT, 128, arid=env.new_id(), size=6))
    await RisingEdge(dut.clk)
    apb = cocotb.start_soon(env.apb_access("host_apb", defs.REG_ID))
    offered = await first_cycle_probe(env, ("s_axi_arvalid", "host_apb_psel"))
    await FallingEdge(dut.clk)
    offered.update(await first_cycle_probe(env, ("m_fab_req_credit", "m_fab_rsp_credit", "m_fab_dat_credit")))
    assert all(offered.values()), f"not all offered in the first cycle after the host reset: {offered}"
    env.coverage.event("access_first_cycle_after_host_reset")
    value, error, waits = await apb
    assert (value, error, waits) == (defs.ID_HOST, 0, 0), \
        f"APB read of ID in the first cycle: {value:#x} pslverr {error} after {waits} wait states"
    env.fabric.hold_rate = 0.2
    await env.wait_link_up()
    await read
    await env.drain(limit=40000)
    clean = [line for line in lines if not env.memory.order(line).poisoned]
    before = env.failed_reads()
    for _ in range(int(60 * scale())):
        random_read(env, env.rng, clean)
    await env.drain()
    dut._log.info(f"after host reset: {env.summary()}")
    assert env.failed_reads() == before, "SLVERR after the link came back up"
    env.check_link_quiet()
    env.finish("host_reset_first_cycle_access")


def link_window_watch(env, state):
    """After a host reset: the first cycle the device sends INIT (its link is down), and its first later non-INIT flit."""
    async def watch():
        dut = env.dut
        while "up" not in state:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.device_tx_valid.value):
                continue
            init = Flit.decode(int(dut.device_tx_flit.value)).word.init
            if init and "down" not in state:
                state["down"] = env.cycle
            elif not init and "down" in state:
                state["up"] = env.cycle
    return cocotb.start_soon(watch())


def handshake_log(env, log):
    """Cycle of every AR and AW handshake from now on."""
    async def watch():
        dut = env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
                log["ar"].append(env.cycle)
            if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
                log["aw"].append(env.cycle)
    return cocotb.start_soon(watch())


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def host_reset_link_down_window(dut):
    """GPU reads and writes accepted while the device knows the link is down after a host reset.

    Such a read gets SLVERR without using the link, and such a write is held
    and sent once the link is up, so it completes with OKAY. All of them and
    the traffic before share two AXI IDs, whose order must hold across the
    link down.
    """
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(16, base=0x1000)
    ids = [env.new_id() for _ in range(2)]
    task = cocotb.start_soon(traffic(env, lines, int(100 * scale()), ids))
    await env.wait_cycles(200)
    task.cancel()
    await FallingEdge(dut.clk)
    env.gpu.link_disrupted()
    dut.host_rst_n.value = 0
    window = {}
    link_window_watch(env, window)
    await env.wait_cycles(RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.host_rst_n.value = 1
    for _ in range(400):
        if "down" in window:
            break
        await env.wait_cycles(1)
    assert "down" in window, "the device never went back to INIT after the host reset"
    quiet_channels(env, (env.axi.read_if.ar_channel, env.axi.write_if.aw_channel, env.axi.write_if.w_channel))
    log = {"ar": [], "aw": []}
    handshake_log(env, log)
    reads, writes = [], []
    for index in range(3):
        line = lines[index]
        data = bytes(env.rng.getrandbits(8) for _ in range(16))
        writes.append(cocotb.start_soon(env.axi.write((line << defs.LINE_SHIFT) + 16 * index, data,
                                                      awid=ids[index % 2], size=6)))
        reads.append(cocotb.start_soon(env.axi.read((lines[8 + index] << defs.LINE_SHIFT), 16,
                                                    arid=ids[index % 2], size=4)))
        await env.wait_cycles(1)
    await env.wait_link_up()
    read_resps = [(await read).resp for read in reads]
    write_resps = [(await write).resp for write in writes]
    dut._log.info(f"device link down from cycle {window['down']} to {window.get('up')}; AR at {log['ar']}, "
                  f"AW at {log['aw']}; reads {read_resps}, writes {write_resps}")
    inside = [i for i, cycle in enumerate(log["ar"][:3]) if window["down"] <= cycle < window["up"] - 2]
    assert inside, "no read was accepted while the link was down"
    for i in inside:
        assert read_resps[i] == AxiResp.SLVERR, f"read {i} accepted at cycle {log['ar'][i]} with the link down answered {read_resps[i]}"
    for i, cycle in enumerate(log["aw"][:3]):
        if window["down"] <= cycle < window["up"] - 2:
            assert write_resps[i] == AxiResp.OKAY, f"write {i} accepted at cycle {cycle} with the link down answered {write_resps[i]}"
    await env.drain(limit=40000)
    for line in lines[:3]:
        env.read(line << defs.LINE_SHIFT, 2, 6)
    await env.drain()
    dut._log.info(f"after host reset: {env.summary()}")
    env.check_link_quiet()
    env.finish("host_reset_link_down_window")


async def reset_edge(env, name, level):
    """Drive one agent's rst_n at the next falling edge."""
    await FallingEdge(env.dut.clk)
    getattr(env.dut, f"{name}_rst_n").value = level
    if level:
        return
    if name == "dev":
        env.gpu.device_reset()
    env.gpu.link_disrupted()


async def reset_agent(env, name, hold=RESET_CYCLES):
    """Hold one agent's rst_n low over `hold` rising edges, from the next falling edge."""
    await reset_edge(env, name, 0)
    await env.wait_cycles(hold)
    await reset_edge(env, name, 1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def resets_during_replays(dut):
    """Each agent in turn is reset while random CRC errors keep both directions replaying.

    The errors stay on through bring-up, so INIT flits are lost too. Once they
    stop, reads must succeed again.
    """
    env = Loopback(dut, transmit_logs=True)
    await env.start()
    lines = env.cpu_lines(24, base=0x1100)
    env.home.start_cpus(lines, operations=int(60 * scale()), store_lines=lines[:8], think=40)
    for name in ("host", "dev"):
        env.inject("to_host", INJECT_RATE, rate=3000, seed=env.seed * 5 + 1)
        env.inject("to_device", INJECT_RATE, rate=3000, seed=env.seed * 5 + 2)
        task = cocotb.start_soon(traffic(env, lines, int(150 * scale())))
        await env.wait_cycles(250)
        if name == "dev":
            task.cancel()
        await reset_agent(env, name)
        await env.wait_cycles(150)
        task.cancel()
        env.inject("to_host", INJECT_OFF)
        env.inject("to_device", INJECT_OFF)
        await env.wait_link_up()
        await env.drain(limit=40000)
    clean = [line for line in lines if not env.memory.order(line).poisoned]
    before = env.failed_reads()
    for _ in range(int(60 * scale())):
        random_read(env, env.rng, clean)
    await env.drain()
    dut._log.info(f"corrupted flits to host {int(dut.to_host_corrupted_count.value)}, to device "
                  f"{int(dut.to_device_corrupted_count.value)}; {env.summary()}")
    assert env.failed_reads() == before, "SLVERR after the link came back up"
    await env.check_flit_delivery()
    env.check_link_quiet()
    env.finish("resets_during_replays")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def device_reset_with_slow_host(dut):
    """The device is reset while the host still waits on DDR (latency 400) for 96 full-line reads.

    The link is back up long before those reads finish, and new full-line
    reads of other lines reuse the MSHR tags at once. The host's orphaned
    trackers must send nothing, so no stale ReadData meets a new request.
    """
    env = Loopback(dut, ddr_latency=400)
    await env.start()
    old = env.cpu_lines(96, base=0x1200)
    new = env.cpu_lines(96, base=0x1300)
    # one read first, so the host has finished its own bring-up
    env.read(env.cpu_lines(1, base=0x1380)[0] << defs.LINE_SHIFT, 1, 4)
    await env.drain()
    for line in old:
        env.read(line << defs.LINE_SHIFT, 2, 6)
    await env.wait_cycles(150)
    asked = env.home.stats["req_op1"]
    await reset_agent(env, "dev")
    await env.wait_link_up()
    for line in new:
        env.read(line << defs.LINE_SHIFT, 2, 6)
    await env.drain(limit=40000)
    dut._log.info(f"{asked} RdShared at the device reset; {env.summary()}")
    assert asked >= 64, "too few host misses were open at the device reset"
    assert env.failed_reads() == 0 and env.gpu.reads_done == len(new) + 1
    await env.wait_cycles(600)
    env.check_link_quiet()
    env.finish("device_reset_with_slow_host")


async def packet_on_tap(env, tap, opcode, whole=False):
    """Wait for a packet of `opcode` on a PHY tap (``device_tx``, ``host_tx``) and return the cycle of its
    header flit, or with `whole` of its last flit. It returns just after the rising edge that presents the
    flit, so a reset driven at the next falling edge keeps the agent from sending the flit after it.

    Start it with no data packet in flight on the tap and no CRC error injected.
    """
    dut = env.dut
    assembler = PacketAssembler(tap)
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not int(getattr(dut, f"{tap}_valid").value):
            continue
        flit = Flit.decode(int(getattr(dut, f"{tap}_flit").value))
        if flit.word.init or not flit.word.sequenced:
            continue
        if whole:
            if any(packet.header.opcode == opcode for packet in assembler.take(flit)):
                return env.cycle
            continue
        for index, kind in enumerate(flit.word.kinds):
            if kind in defs.HEADER_KINDS and Header.decode(flit.slot(index)).opcode == opcode:
                return env.cycle


async def reads_after_bring_up(env, lines, count):
    """Reads of lines no reset poisoned must all succeed."""
    clean = [line for line in lines if not env.memory.order(line).poisoned]
    before = env.failed_reads()
    for _ in range(count):
        random_read(env, env.rng, clean)
    await env.drain()
    assert env.failed_reads() == before, "SLVERR after the link came back up"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def one_edge_resets_in_traffic(dut):
    """Each agent in turn is held in reset over exactly one rising edge, with the link up and reads and
    writes running. Every port check holds, the link comes up again and reads after bring-up succeed."""
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(32, base=0x1400)
    env.home.start_cpus(lines, operations=int(40 * scale()), store_lines=lines[:8], think=60)
    for name in ("host", "dev"):
        task = cocotb.start_soon(traffic(env, lines, int(100 * scale())))
        await env.wait_cycles(250)
        if name == "dev":
            task.cancel()
        env.coverage.event("host_reset_in_traffic" if name == "host" else "device_reset_in_traffic")
        await reset_agent(env, name, hold=1)
        await env.wait_link_up()
        task.cancel()
        await env.drain(limit=40000)
    await reads_after_bring_up(env, lines, int(60 * scale()))
    dut._log.info(env.summary())
    env.check_link_quiet()
    env.finish("one_edge_resets_in_traffic")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_down_at_first_data_beat(dut):
    """A full-line read of CPU memory is answered about 20 cycles after its ReadSectors, and the host agent
    is reset just after its ReadData leaves, so that the device's link goes down around the cycle it takes
    the ReadData's first four-slot beat. The cycle of that take is not seen at the ports, so the reset is
    swept over a window after the header flit, held over two rising edges and then one.

    The read may end SLVERR, and every later read must return its data.
    """
    env = Loopback(dut)
    await env.start()
    lines = env.cpu_lines(64, base=0x1500)
    fresh = iter(lines)
    rounds = []
    for hold in (2, 1):
        for offset in range(7):
            line = next(fresh)
            await env.drain()
            await env.wait_cycles(40)
            header = cocotb.start_soon(packet_on_tap(env, "host_tx", defs.OP_READ_DATA))
            env.read(line << defs.LINE_SHIFT, 2, 6)
            sent = await header
            dut._log.info(f"ReadData header at host_tx in cycle {sent}, host reset {offset} cycles later, held {hold}")
            await env.wait_cycles(offset)
            await reset_agent(env, "host", hold=hold)
            await env.wait_link_up()
            await env.drain(limit=20000)
            rounds.append((sent, offset, hold))
            # the next read, on a line the reset left clean
            before = env.failed_reads()
            env.read(next(fresh) << defs.LINE_SHIFT, 2, 6)
            await env.drain()
            assert env.failed_reads() == before, \
                f"SLVERR on the read after a host reset {offset} cycles after the ReadData header (held {hold})"
    dut._log.info(f"ReadData header at host_tx, reset offset and hold: {rounds}; {env.summary()}")
    await reads_after_bring_up(env, list(fresh), int(40 * scale()))
    env.check_link_quiet()
    env.finish("link_down_at_first_data_beat")
