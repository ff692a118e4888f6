"""Loopback environment: clocks, resets, drivers, monitors, models and watchdog."""

import logging
import os
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge  # noqa: E402
from cocotb.utils import get_sim_time  # noqa: E402
from cocotbext.apb import ApbBus, ApbMaster  # noqa: E402
from cocotbext.axi import AxiBus, AxiMaster  # noqa: E402

from dv.fabric.gddr import Gddr  # noqa: E402
from dv.fabric.home import Home  # noqa: E402
from dv.fabric.l1 import GpuL1  # noqa: E402
from dv.fabric.port import FabricPort  # noqa: E402
from dv.fabric.sched import Scheduler  # noqa: E402
from dv.model import defs  # noqa: E402
from dv.model.agents import GpuPortModel, LinkScoreboard  # noqa: E402
from dv.model.axi import Burst  # noqa: E402
from dv.model.filter import FilterModel  # noqa: E402
from dv.model.flit import LINK_WORD_LSB, Flit, LinkReceiver, crc_good, LinkTransmitLog, PacketAssembler  # noqa: E402
from dv.model.memory import MemoryModel  # noqa: E402
from dv.model.regs import Registers  # noqa: E402

from cover import Coverage, export  # noqa: E402
from power_up import check_reset_values  # noqa: E402

CLOCK_NS = 2.5
CPU_BASE_LINE = 0x10000
GPU_BASE_LINE = 1 << 40
INJECT_OFF, INJECT_INDEX, INJECT_RATE, INJECT_PREDICATE = 0, 1, 2, 3
PRED_THREE_DATA_PACKETS, PRED_SEQUENCED, PRED_INIT, PRED_IDLE, PRED_DATA_HEADER, PRED_THREE_OR_RATE = 1, 2, 3, 4, 5, 6


def test_seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def scale():
    """Multiplier on transaction counts, for longer runs outside CI."""
    return float(os.environ.get("RK_TEST_SCALE", "1"))


def pause_generator(rng, rate):
    while True:
        yield rng.random() < rate


class Loopback:
    # the first start of a simulation is its power-up
    powered_up = False

    def __init__(self, dut, seed=None, link_monitor=True, transmit_logs=False, backpressure=0.2,
                 ddr_latency=20, to_host_delay=6, to_device_delay=6, watchdog_cycles=6000,
                 fabric_hold=0.2, gddr_latency=40):
        self.dut = dut
        self.seed = test_seed() if seed is None else seed
        self.rng = random.Random(self.seed)
        self.coverage = Coverage()
        self.memory = MemoryModel(self.seed)
        self.gpu = GpuPortModel(self.memory, self.coverage)
        self.link = LinkScoreboard(self.memory, self.coverage)
        self.sched = Scheduler()
        self.home = Home(self.sched, self.memory, self.seed, ddr_latency=ddr_latency)
        self.fabric = FabricPort(dut, self.home, self.sched, self.seed, hold_rate=fabric_hold)
        self.filter = FilterModel()
        self.filter.read_passed_by_write = self.home.read_passed_by_write
        self.l1 = GpuL1(dut, self.seed, [GPU_BASE_LINE + i for i in range(64)])
        self.gddr_latency = gddr_latency
        self.invariant_checks = 0
        self.resets_in_progress = {"dev": False, "host": False}
        # an agent's reset whose session its peer has not yet ended
        self.session_ending = {"dev": False, "host": False}
        self.link_monitor = link_monitor
        self.transmit_logs = transmit_logs
        self.backpressure = backpressure
        self.to_host_delay = to_host_delay
        self.to_device_delay = to_device_delay
        self.watchdog_cycles = watchdog_cycles
        self.cycle = 0
        self.progress_cycle = 0
        self.receivers = {"to_host": LinkReceiver("to_host"), "to_device": LinkReceiver("to_device")}
        self.assemblers = {"to_host": PacketAssembler("to_host"), "to_device": PacketAssembler("to_device")}
        self.tx_logs = {"to_host": LinkTransmitLog("device_tx"), "to_device": LinkTransmitLog("host_tx")}
        self.reset_seen = {"dev": False, "host": False}
        # flits entering each PHY lane since its reset, near the lane's own count
        self.lane_flits = {"to_host": 0, "to_device": 0}
        # sessions after a reset, see track_sessions
        self.first_flit = {"dev": None, "host": None}
        self.session_open = {"to_host": None, "to_device": None}
        # B OKAY only after a WriteDone, checked until the first reset after bring-up
        self.b_after_write_done = False
        self.okay_writes = 0
        self.next_id = 0

    # bring-up

    def idle_inputs(self):
        dut = self.dut
        for name in ("to_host", "to_device"):
            getattr(dut, f"{name}_inject_mode").value = INJECT_OFF
            getattr(dut, f"{name}_inject_index").value = 0
            getattr(dut, f"{name}_inject_rate").value = 0
            getattr(dut, f"{name}_inject_seed").value = self.seed & 0xFFFFFFFF
            getattr(dut, f"{name}_inject_predicate").value = 0
            getattr(dut, f"{name}_inject_limit").value = 0
            getattr(dut, f"{name}_inject_bit").value = 0
        dut.to_host_delay.value = self.to_host_delay
        dut.to_device_delay.value = self.to_device_delay
        dut.meter_enable.value = 0
        dut.wstrb_clear.value = 0
        dut.rtt_arm.value = 0
        for prefix in ("dev_apb", "host_apb"):
            for field in ("psel", "penable", "pwrite", "paddr", "pwdata"):
                getattr(dut, f"{prefix}_{field}").value = 0

    async def start(self, reset_cycles=8):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.idle_inputs()
        dut.phy_rst_n.value = 0
        dut.dev_rst_n.value = 0
        dut.host_rst_n.value = 0
        for name in ("s_axi", "m_axi", "dev_apb", "host_apb"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.dev_rst_n, reset_active_level=False)
        self.gddr = Gddr(dut, self.memory.seed, latency=self.gddr_latency, ready_rate=1 - self.backpressure,
                         valid_rate=1 - self.backpressure / 2)
        if self.backpressure:
            for channel in (self.axi.read_if.ar_channel, self.axi.read_if.r_channel, self.axi.write_if.aw_channel,
                            self.axi.write_if.w_channel, self.axi.write_if.b_channel):
                channel.set_pause_generator(pause_generator(random.Random(self.rng.random()), self.backpressure))
        self.dev_apb = ApbMaster(ApbBus.from_prefix(dut, "dev_apb"), dut.clk)
        self.host_apb = ApbMaster(ApbBus.from_prefix(dut, "host_apb"), dut.clk)
        self.dev_regs = Registers(self.dev_apb)
        self.host_regs = Registers(self.host_apb)
        # the filter model learns from the link monitor, so without it lookups go unchecked
        self.l1.attach(self.filter if self.link_monitor else None, lambda: self.cycle, self.memory, self.gddr,
                       self.gpu_read_line, self.gpu_write_bytes)
        cocotb.start_soon(self.fabric.run())
        cocotb.start_soon(self.gddr.run())
        cocotb.start_soon(self.l1.run())
        cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, reset_cycles)
        dut.phy_rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        dut.dev_rst_n.value = 1
        dut.host_rst_n.value = 1
        cocotb.start_soon(self.watchdog())
        power_up = None
        if not Loopback.powered_up:
            Loopback.powered_up = True
            power_up = cocotb.start_soon(check_reset_values(self.dev_regs, self.host_regs, get_sim_time("ps"),
                                                            int(CLOCK_NS * 1000)))
        await self.wait_link_up()
        if power_up is not None:
            await power_up
            await RisingEdge(dut.clk)
        self.b_after_write_done = self.link_monitor
        self.okay_writes = 0
        self.link.write_answers = 0

    async def wait_link_up(self, limit=4000):
        """The link is up once both directions carry flits other than INIT."""
        dut = self.dut
        seen = {"dev": False, "host": False}
        for _ in range(limit):
            await FallingEdge(dut.clk)
            await ReadOnly()
            for side, name in (("dev", "device_tx"), ("host", "host_tx")):
                if int(getattr(dut, f"{name}_valid").value):
                    flit = Flit.decode(int(getattr(dut, f"{name}_flit").value))
                    seen[side] = not flit.word.init
            if all(seen.values()):
                await RisingEdge(dut.clk)
                self.gpu.link_restored(self.cycle)
                return
        raise AssertionError(f"link not up {limit} cycles after reset")

    # monitors

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.dev_rst_n.value):
                self.sample_axi()
            if int(dut.phy_rst_n.value):
                self.lane_flits["to_host"] += int(dut.device_tx_valid.value)
                self.lane_flits["to_device"] += int(dut.host_tx_valid.value)
            self.note_resets()
            receiving = self.receivers_running()
            if self.link_monitor and int(dut.phy_rst_n.value):
                self.track_sessions()
                self.sample_transmit()
                self.sample_link(receiving)
            if self.link_monitor:
                self.check_invariants()

    def note_resets(self):
        for name, peer in (("dev", "host"), ("host", "dev")):
            low = not int(getattr(self.dut, f"{name}_rst_n").value)
            if low and not self.resets_in_progress[name] and self.reset_seen[name]:
                if name == "dev":
                    self.filter.device_reset()
                # the agent takes nothing more of the peer's session before its reset
                self.end_session(peer)
                self.session_ending[name] = True
                if not self.link_monitor:
                    self.end_session(name)
            self.resets_in_progress[name] = low

    def end_session(self, name):
        """The session before `name`'s reset ends once its peer's link goes down or the peer is reset."""
        if not self.session_ending[name]:
            return
        self.session_ending[name] = False
        if name == "dev":
            self.filter.device_session_ended()
        else:
            self.filter.host_session_ended()

    def check_invariants(self):
        """Every cycle: the filter covers each GPU-memory line a host cache may hold (except between a
        device reset and its DeviceFlushDone), and no such line may sit in a GPU L1 at the same time."""
        self.invariant_checks += 1
        held = self.home.device_lines_held()
        if not held:
            return
        if self.filter.complete:
            for line in held:
                if self.filter.covered_since(line) is None:
                    holders = {h: defs.MOESI_NAMES[s] for h, s in self.home.entry(line).holders.items()}
                    raise AssertionError(f"cycle {self.cycle}: GPU-memory line {line:#x} held by {holders} "
                                         f"and not covered by the filter")
        both = held & self.l1.may_cache
        if both:
            line = min(both)
            raise AssertionError(f"cycle {self.cycle}: GPU-memory line {line:#x} sits in a host cache "
                                 f"({self.home.entry(line).holders}) while a GPU L1 may cache it")

    def receivers_running(self):
        """The directions whose receiving agent is out of reset, once both agents have been reset.

        Flits before the first reset come from a random start state, and a
        PHY delay of zero passes them straight to the taps, so they are not
        checked. While one agent is in reset the other still takes the flits
        sent before that reset, up to the reset agent's first INIT.
        """
        running = {}
        for name, into in (("dev", "to_device"), ("host", "to_host")):
            if not int(getattr(self.dut, f"{name}_rst_n").value):
                self.reset_seen[name] = True
                self.b_after_write_done = False
                running[into] = False
                # the agent's own receiver starts afresh, whatever INIT it hears next
                self.receivers[into].reset()
                self.assemblers[into].reset()
            else:
                running[into] = True
        seen = all(self.reset_seen.values())
        return {into: up and seen for into, up in running.items()}

    def track_sessions(self):
        """After an agent's reset, the cycle at its receive tap from which the peer's flits belong to the new
        session: that of the peer's first INIT sent once the agent's first new flit has reached it."""
        dut = self.dut
        for side, peer, tx, peer_tx, into, out_delay, back_delay in (
                ("dev", "host", "device_tx", "host_tx", "to_device", self.to_host_delay, self.to_device_delay),
                ("host", "dev", "host_tx", "device_tx", "to_host", self.to_device_delay, self.to_host_delay)):
            if not int(getattr(dut, f"{side}_rst_n").value):
                self.first_flit[side] = None
                self.session_open[into] = None
                continue
            if self.first_flit[side] is None:
                if not int(getattr(dut, f"{tx}_valid").value):
                    continue
                self.first_flit[side] = self.cycle
            if self.session_open[into] is not None or self.cycle < self.first_flit[side] + out_delay:
                continue
            if int(getattr(dut, f"{peer}_rst_n").value) and int(getattr(dut, f"{peer_tx}_valid").value):
                if Flit.decode(int(getattr(dut, f"{peer_tx}_flit").value)).word.init:
                    self.session_open[into] = self.cycle + back_delay

    def sample_axi(self):
        dut = self.dut
        cycle = self.cycle
        if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
            burst = Burst(int(dut.s_axi_araddr.value), int(dut.s_axi_arlen.value), int(dut.s_axi_arsize.value),
                          int(dut.s_axi_arburst.value))
            line = burst.line
            self.coverage.epoch(bool(self.memory.order(line).pending))
            self.gpu.ar(cycle, int(dut.s_axi_arid.value), burst)
        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            burst = Burst(int(dut.s_axi_awaddr.value), int(dut.s_axi_awlen.value), int(dut.s_axi_awsize.value),
                          int(dut.s_axi_awburst.value))
            self.gpu.aw(cycle, int(dut.s_axi_awid.value), burst)
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            # the testbench top clears the strobes on their way in while wstrb_clear is set
            strobes = 0 if int(dut.wstrb_clear.value) else int(dut.s_axi_wstrb.value)
            self.gpu.w(cycle, int(dut.s_axi_wdata.value), strobes, int(dut.s_axi_wlast.value))
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            self.gpu.r(cycle, int(dut.s_axi_rid.value), int(dut.s_axi_rdata.value), int(dut.s_axi_rresp.value),
                       int(dut.s_axi_rlast.value))
            self.progress_cycle = cycle
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            self.gpu.b(cycle, int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value))
            self.progress_cycle = cycle
            if int(dut.s_axi_bresp.value) == defs.RESP_OKAY:
                self.okay_writes += 1
                if self.b_after_write_done and self.okay_writes > self.link.write_answers:
                    raise AssertionError(f"cycle {cycle}: B OKAY number {self.okay_writes} with only "
                                         f"{self.link.write_answers} WriteDone received")

    def sample_transmit(self):
        """Each sender's flits, from its first reset on, whether or not its peer is in reset."""
        dut = self.dut
        if not self.transmit_logs:
            return
        for direction, side, tx in (("to_host", "dev", "device_tx"), ("to_device", "host", "host_tx")):
            sending = int(getattr(dut, f"{side}_rst_n").value) and int(getattr(dut, f"{tx}_valid").value)
            if self.reset_seen[side] and sending:
                self.tx_logs[direction].take(int(getattr(dut, f"{tx}_flit").value))

    def sample_link(self, receiving):
        dut = self.dut
        for direction, tap, sender in (("to_host", "host_rx", "dev"), ("to_device", "device_rx", "host")):
            if not receiving[direction] or not int(getattr(dut, f"{tap}_valid").value):
                continue
            raw = int(getattr(dut, f"{tap}_flit").value)
            if not int(getattr(dut, f"{tap}_corrupted").value) and not crc_good(raw):
                raise AssertionError(f"cycle {self.cycle}: {direction} flit left its sender with a bad CRC")
            opened = self.session_open[direction]
            if opened is None or self.cycle < opened:
                continue
            receiver = self.receivers[direction]
            was_up = receiver.up
            flit = receiver.take(raw)
            # An INIT with JUST_RESET that finds this end already down (its own agent was reset as well)
            # still ends the peer's old session
            peer_reset = flit is None and crc_good(raw) and (raw >> (LINK_WORD_LSB + 40)) & 3 == 3
            if (was_up or peer_reset) and not receiver.up:
                self.assemblers[direction].reset()
                self.link.link_down()
                self.end_session(sender)
            if flit is None:
                continue
            for packet in self.assemblers[direction].take(flit):
                if direction == "to_host":
                    self.link.to_host(self.cycle, packet)
                    self.filter.to_host(self.cycle, packet)
                else:
                    self.link.to_device(self.cycle, packet)
                    self.filter.to_device(self.cycle, packet)

    async def watchdog(self):
        dut = self.dut
        while True:
            await ClockCycles(dut.clk, 256)
            busy = self.gpu.outstanding() > 0 or not self.axi.idle()
            if not busy:
                self.progress_cycle = self.cycle
                continue
            if self.cycle - self.progress_cycle > self.watchdog_cycles:
                waiting = [f"read ID {r.id:#x} addr {r.burst.addr:#x} from cycle {r.cycle}"
                           for queue in self.gpu.reads.values() for r in queue]
                waiting += [f"write ID {w.id:#x} addr {w.burst.addr:#x} from cycle {w.cycle}, "
                            f"{len(w.beats)} of {w.burst.beats} W beats"
                            for queue in self.gpu.writes.values() for w in queue]
                handshakes = {name: int(getattr(dut, f"s_axi_{name}").value)
                              for name in ("awvalid", "awready", "wvalid", "wready", "arvalid", "arready")}
                dut._log.error(f"waiting at cycle {self.cycle}: {waiting[:6]}; {handshakes}")
                raise AssertionError(
                    f"watchdog: no AXI response for {self.cycle - self.progress_cycle} cycles with "
                    f"{self.gpu.outstanding()} transactions outstanding (link outstanding {self.link.outstanding()}, "
                    f"fabric queues snp {len(self.home.snp_out)} rsp {len(self.home.rsp_out)} dat {len(self.home.dat_out)}, "
                    f"fabric credits {self.fabric.credits}; {self.summary()})")

    # traffic

    def new_id(self):
        self.next_id = (self.next_id + 1) % (1 << defs.AXI_ID_W)
        return self.next_id

    def read(self, address, beats, size, burst=defs.BURST_INCR, arid=None):
        arid = self.new_id() if arid is None else arid
        length = (beats << size) - (address % (1 << size))
        return self.axi.init_read(address, length, arid=arid, burst=burst, size=size)

    def gpu_read_line(self, address):
        return self.axi.init_read(address, defs.LINE_BYTES, arid=self.new_id(), size=6)

    def gpu_write_bytes(self, address, data):
        return self.axi.init_write(address, data, awid=self.new_id(), size=6)

    async def wait_until(self, condition, limit, what):
        """Wait for a condition checked once a cycle, failing with `what` after `limit` cycles."""
        for _ in range(limit):
            if condition():
                return
            await ClockCycles(self.dut.clk, 1)
        raise AssertionError(f"{what} not seen within {limit} cycles ({self.summary()})")

    async def cpus_finish(self, stall_limit=20000):
        """Wait for the CPU caches' random operations, however long they run, failing once none has
        started for `stall_limit` cycles."""
        cpus = self.home.cpus
        while any(cpu.running for cpu in cpus):
            started = sum(cpu.operations_started for cpu in cpus)
            await self.wait_until(lambda: (not any(cpu.running for cpu in cpus)
                                           or sum(cpu.operations_started for cpu in cpus) != started),
                                  stall_limit, "a CPU operation")

    async def settle(self, limit=40000):
        """GPU model, CPU caches, home and proxy all idle, and every GPU transaction answered."""
        await self.wait_until(lambda: (self.l1.idle() and self.axi.idle() and self.gpu.outstanding() == 0
                                       and self.sched.idle() and self.home.proxy_idle() and self.gddr.idle()),
                              limit, "idle GPU, CPUs, home and proxy")

    async def wait_cycles(self, cycles):
        await ClockCycles(self.dut.clk, cycles)

    def write(self, address, data, size=6, arid=None, strobes=None):
        awid = self.new_id() if arid is None else arid
        return self.axi.init_write(address, data, awid=awid, size=size)

    async def drain(self, limit=20000):
        dut = self.dut
        for _ in range(limit // 16):
            await ClockCycles(dut.clk, 16)
            if self.axi.idle() and self.gpu.outstanding() == 0:
                return
        raise AssertionError(f"traffic not drained after {limit} cycles: {self.gpu.outstanding()} outstanding")

    async def set_granule(self, granule):
        await self.dev_apb.write(defs.REG_CONTROL, granule.to_bytes(4, "little"))
        self.coverage.granule = granule
        self.gpu.granule = granule

    def inject(self, direction, mode, index=0, rate=0, predicate=0, limit=0, bit=0, seed=None):
        dut = self.dut
        getattr(dut, f"{direction}_inject_index").value = index
        getattr(dut, f"{direction}_inject_rate").value = rate
        getattr(dut, f"{direction}_inject_predicate").value = predicate
        getattr(dut, f"{direction}_inject_limit").value = limit
        getattr(dut, f"{direction}_inject_bit").value = bit
        if seed is not None:
            getattr(dut, f"{direction}_inject_seed").value = seed
        getattr(dut, f"{direction}_inject_mode").value = mode

    def cpu_lines(self, count, base=0):
        return [CPU_BASE_LINE + base + i for i in range(count)]

    def gpu_lines(self, count, base=0):
        return [GPU_BASE_LINE + base + i for i in range(count)]

    @staticmethod
    def set_lines(filter_entries, set_index, regions, lines_per_region=1, first_region=0):
        """GPU-memory lines in `regions` regions that all fall in one filter set."""
        sets = filter_entries // defs.FILTER_WAYS
        base_region = GPU_BASE_LINE // defs.REGION_LINES
        lines = []
        for index in range(first_region, first_region + regions):
            region = base_region + set_index + index * sets
            lines.extend(region * defs.REGION_LINES + offset for offset in range(lines_per_region))
        return lines

    def failed_reads(self):
        """Reads answered SLVERR other than the bursts the slave must reject."""
        return self.gpu.slverr_reads - self.gpu.rejected_reads

    def check_link_quiet(self):
        """With no GPU transaction open, every request on the link has had its one answer."""
        if self.gpu.outstanding() or not self.axi.idle():
            raise AssertionError(f"link check with {self.gpu.outstanding()} GPU transactions open")
        left = {tag: [hex(r.mask) for r in requests] for tag, requests in self.link.reads.items() if requests}
        if left:
            raise AssertionError(f"ReadSectors never answered, by tag: {left}")
        writes = {tag: len(queue) for tag, queue in self.link.writes.items() if queue}
        if writes:
            raise AssertionError(f"WriteSectors never answered, by tag: {writes}")

    async def check_flit_delivery(self, settle=200):
        """Each direction: the flits a correct receiver took are the sender's first sends, once and in order.

        Flits still in flight when the check runs may be missing from the end,
        so the link is given time to settle first.
        """
        await self.wait_cycles(settle)
        for direction in ("to_host", "to_device"):
            sent = self.tx_logs[direction].first_order
            taken = self.receivers[direction].accepted_keys
            if taken != sent[:len(taken)]:
                first = next((i for i, (a, b) in enumerate(zip(taken, sent)) if a != b), len(sent))
                raise AssertionError(f"{direction}: flit {first} taken by the receiver is not the sender's "
                                     f"flit {first} ({len(taken)} taken, {len(sent)} sent)")
            if not taken:
                raise AssertionError(f"{direction}: no sequenced flit was taken")
            if len(sent) - len(taken) > 2 * defs.PHY_MAX_DELAY + 8:
                raise AssertionError(f"{direction}: {len(sent) - len(taken)} flits sent and never taken")

    @staticmethod
    async def register(apb, address):
        value = await apb.read(address)
        return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)

    async def check_crc_counters(self):
        """Each agent counts exactly the flits its PHY lane corrupted, and their sender replayed
        once a sequenced flit was lost. A lost idle flit needs no replay."""
        dut = self.dut
        for receiver, sender, direction in ((self.dev_apb, self.host_apb, "to_device"),
                                            (self.host_apb, self.dev_apb, "to_host")):
            corrupted = int(getattr(dut, f"{direction}_corrupted_count").value)
            sequenced = int(getattr(dut, f"{direction}_sequenced_corrupted_count").value)
            errors = await self.register(receiver, defs.REG_CNT_CRC_ERR)
            if errors != corrupted:
                raise AssertionError(f"{direction}: CNT_CRC_ERR {errors}, the lane corrupted {corrupted} flits")
            if sequenced and not await self.register(sender, defs.REG_CNT_REPLAY):
                raise AssertionError(f"{direction}: {sequenced} sequenced flits corrupted and the sender's "
                                     f"CNT_REPLAY is 0")

    # hand-driven accesses, for the first cycle after a reset

    async def apb_access(self, prefix, address, write=False, data=0):
        """One APB transfer driven by hand, its setup cycle starting now (call just after a rising edge)."""
        dut = self.dut
        psel = getattr(dut, f"{prefix}_psel")
        penable = getattr(dut, f"{prefix}_penable")
        psel.value = 1
        penable.value = 0
        getattr(dut, f"{prefix}_pwrite").value = int(write)
        getattr(dut, f"{prefix}_paddr").value = address
        getattr(dut, f"{prefix}_pwdata").value = data
        await RisingEdge(dut.clk)
        penable.value = 1
        for wait in range(16):
            await ReadOnly()
            ready = int(getattr(dut, f"{prefix}_pready").value)
            result = (int(getattr(dut, f"{prefix}_prdata").value), int(getattr(dut, f"{prefix}_pslverr").value), wait)
            await RisingEdge(dut.clk)
            if ready:
                psel.value = 0
                penable.value = 0
                return result
        raise AssertionError(f"{prefix} access to {address:#x}: no pready in 16 cycles")

    def snoop_before_client(self, rate, ops=(defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE), cpu_ops=(defs.FAB_RD_UNIQUE,)):
        """Put a CPU request (RdUnique unless told) ahead of some client requests on lines the client holds.

        The home then snoops the client while the client's own request waits
        behind, so the snoop meets a miss in flight at the agent, or, for a
        WriteBack, a line in its writeback buffer.
        """
        home = self.home
        rng = random.Random(self.seed + 23)
        take = home.on_req

        def on_req(req):
            held = home.client_state(req.line) != defs.MOESI_I
            if req.op in ops and held and not home.entry(req.line).busy and rng.random() < rate:
                home.request(rng.choice(home.cpus).name, rng.choice(cpu_ops), req.line, defs.FULL_MASK)
                home.stats[f"snoops_forced_before_op{req.op}"] += 1
            take(req)

        home.on_req = on_req

    def finish(self, name):
        """Sample the cover points kept as counts, and write the coverage file."""
        stats = self.home.stats
        if stats["snoops_with_client_request_queued"]:
            self.coverage.event("snoop_with_client_request_queued")
        if stats["writebacks_stale"]:
            self.coverage.event("stale_writeback")
        if self.gpu.slverr_writes:
            self.coverage.event("write_slverr_link_down")
        if self.gpu.sectors_beyond_need:
            self.coverage.event("sectors_discarded_granule")
        l1 = self.l1
        counts = {
            "lookup_held": l1.held_answers, "lookup_not_held": l1.free_answers, "gpu_l1_hit": l1.l1_hits,
            "gpu_direct_read": l1.direct_reads, "gpu_direct_write": l1.direct_writes,
            "gpu_read_through_link": l1.link_reads, "gpu_write_through_link": l1.link_writes,
            "cpu_read_proxy": stats[f"proxy_op{defs.FAB_MEM_RD}"],
            "cpu_claim_proxy": stats[f"proxy_op{defs.FAB_MEM_CLAIM}"],
            "cpu_write_back_proxy": stats[f"proxy_op{defs.FAB_MEM_WR}"],
            "recall": self.filter.recalls_done, "recall_with_dirty_data": stats["recalls_with_dirty_data"],
            "recall_beside_proxy_wait": stats["recalls_beside_proxy_wait"],
            "line_invalidation": l1.invalidations - len(l1.page_invalidations),
            "page_invalidation": len(l1.page_invalidations), "device_flush": self.home.flushes_done,
            "posted_write_lost": stats["posted_writes_lost"], "proxy_request_resent": stats["proxy_requests_resent"],
            "poisoned_read": stats["poisoned_reads"],
        }
        for event, count in counts.items():
            if count:
                self.coverage.gpu_memory(event)
        export(name)

    def summary(self):
        gpu = self.gpu
        l1 = self.l1
        return (f"reads {gpu.reads_done}/{gpu.read_count}, writes {gpu.writes_done}/{gpu.write_count}, "
                f"GPU direct reads {l1.direct_reads} writes {l1.direct_writes} L1 hits {l1.l1_hits} "
                f"through the link {l1.link_reads}+{l1.link_writes}, lookups {l1.lookups} held {l1.held_answers}, "
                f"recalls {self.filter.recalls_started}/{self.filter.recalls_done}, host requests "
                f"{self.filter.host_requests} open {self.filter.outstanding_requests()}, proxy open {len(self.home.proxy)}, "
                f"SLVERR reads {gpu.slverr_reads} writes {gpu.slverr_writes}, link requests {self.link.read_requests} "
                f"answers {self.link.read_answers}, CPU loads {sum(c.loads for c in self.home.cpus)} stores "
                f"{sum(c.stores for c in self.home.cpus)}, home {dict(self.home.stats)}")
