"""GPU port testbench: AXI master, link-side host, monitors, scoreboards and watchdog."""

import logging
import os
import random
from collections import Counter, defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge
from cocotbext.axi import AxiBurstType, AxiBus, AxiMaster
from cocotbext.axi.axi_master import AxiReadRespCmd

from dv.model import defs
from dv.model.agents import GpuPortModel, LinkScoreboard
from dv.model.axi import Burst, write_bytes
from dv.model.flit import Header, Packet
from dv.model.memory import CheckError, MemoryModel

from gpu_port_cover import Coverage
from gpu_port_host import LinkHost, data_beats

CLOCK_NS = 2.5
MSHRS = 256
WAITERS = 1024
# A link_up edge may take this many cycles to reach the intake
LINK_SETTLE_CYCLES = 3
# The walk after a link down starts this many cycles after link_down and visits one MSHR a cycle,
# and a read reaches the MSHR table three cycles after it is taken
WALK_DELAY_CYCLES = 16
INTAKE_CYCLES = 3


def test_seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def pauses(rng, rate):
    while True:
        yield rng.random() < rate


def value(signal):
    return int(signal.value)


class InboundChannel:
    """Offers packets to one of the port's inbound channels (s_dat, s_rsp)."""

    def __init__(self, dut, prefix, data):
        self.valid = getattr(dut, prefix + "valid")
        self.ready = getattr(dut, prefix + "ready")
        self.header = getattr(dut, prefix + "header")
        self.is_data = data
        if data:
            self.data = getattr(dut, prefix + "data")
            self.count = getattr(dut, prefix + "count")
            self.last = getattr(dut, prefix + "last")
        self.gap = 0.0
        self.clear()

    def clear(self):
        self.current = None
        self.beats = None
        self.beat = 0
        self.offering = False
        self.valid.value = 0

    def drive(self, rng, queue, hold):
        if self.offering:
            return
        if self.current is None:
            if hold or not queue or (self.gap and rng.random() < self.gap):
                self.valid.value = 0
                return
            self.current = queue.pop(0)
            self.beat = 0
            if self.is_data:
                self.beats = data_beats(self.current[2])
        elif self.gap and rng.random() < self.gap:
            self.valid.value = 0
            return
        self.header.value = self.current[0].encode()
        if self.is_data:
            count, data, last = self.beats[self.beat]
            self.count.value = count
            self.data.value = data
            self.last.value = int(last)
        self.valid.value = 1
        self.offering = True

    def taken(self):
        """In the read-only phase: the finished packet once its last beat is taken."""
        if not self.offering or not value(self.ready):
            return None
        self.offering = False
        if self.is_data and self.beat + 1 < len(self.beats):
            self.beat += 1
            return None
        done = self.current
        self.current = None
        return done

    @property
    def busy(self):
        return self.current is not None


class HeldValid:
    """Checks the valid/ready rule on one of the port's outputs."""

    def __init__(self, name, valid, ready, payload):
        self.name = name
        self.valid = valid
        self.ready = ready
        self.payload = payload
        self.waiting = None

    def sample(self, cycle):
        valid = value(self.valid)
        if self.waiting is not None:
            if not valid:
                raise CheckError(f"cycle {cycle}: {self.name} valid dropped before the transfer")
            now = tuple(value(signal) for signal in self.payload)
            if now != self.waiting:
                raise CheckError(f"cycle {cycle}: {self.name} payload changed while valid waited")
        if valid and not value(self.ready):
            self.waiting = tuple(value(signal) for signal in self.payload)
        else:
            self.waiting = None
        return valid and value(self.ready)

    def reset(self):
        self.waiting = None


class WriteDataGate:
    """Holds each write's W beats until a set number of cycles after its AW is offered.

    It sets the W source's pause flag in the read-only phase, so the flag is in
    place before the source's next clock edge and no beat leaks past the budget.
    """

    def __init__(self, rng, lags=(0, 10), gap=0.0):
        self.rng = rng
        self.lags = lags
        self.gap = gap
        self.releases = deque()
        self.allowed = 0
        self.taken = 0

    def offered(self, cycle, beats):
        self.releases.append((cycle + self.rng.randint(*self.lags), beats))

    def update(self, cycle, channel):
        while self.releases and self.releases[0][0] <= cycle:
            self.allowed += self.releases.popleft()[1]
        channel.pause = self.taken >= self.allowed or (self.gap > 0 and self.rng.random() < self.gap)


class PortStatistics:
    """Running totals of the statistics outputs and of what the testbench saw on the ports."""

    FIELDS = ("read", "read_merged", "followup", "write", "discarded", "discard_cycles",
              "read_data", "read_data_spare", "requests", "followups_certain", "followups_possible",
              "first_requests_certain", "good_reads", "rejected_reads", "rejected_writes",
              "reads_link_down")

    def __init__(self):
        for name in self.FIELDS:
            setattr(self, name, 0)
        # per tag: line of the last ReadSectors, or None after a WriteSectors
        self.tag_line = {}

    def snapshot(self):
        return {name: getattr(self, name) for name in self.FIELDS}

    def since(self, snapshot):
        return {name: getattr(self, name) - snapshot[name] for name in self.FIELDS}


class GpuPortEnv:
    def __init__(self, dut, seed=None, watchdog_cycles=3000):
        self.dut = dut
        self.log = logging.getLogger("cocotb.gpu_port_tb")
        self.seed = test_seed() if seed is None else seed
        self.rng = random.Random(self.seed)
        self.coverage = Coverage()
        self.memory = MemoryModel(self.seed)
        self.model = GpuPortModel(self.memory, self.coverage)
        self.links = LinkScoreboard(self.memory, self.coverage)
        self.host = LinkHost(self.seed, self.rng)
        self.watchdog_cycles = watchdog_cycles
        self.cycle = 0
        self.progress_cycle = 0
        self.error = None
        self.in_reset = True
        self.reset_cycles = 0
        self.link_up = 0
        self.link_up_changed = 0
        self.link_down_pulse = False
        # cycles in which the port last saw link_down and a rising link_up
        self.link_down_seen = None
        self.link_up_seen = None
        self.link_up_before = 0
        # per line with a request on the link at the last link down: the newest such request's tag
        # and the reads of the line then open, and the lines read since before the walk reached that tag
        self.stale_reads = {}
        self.stale_lines_read = set()
        self.quiesce = False
        # a link drop armed by drop_link, and the cycle of the last one
        self.drop_when = None
        self.drop_cycle = None
        self.drop_channels = False
        self.granule = 0
        self.req_ready_rate = 1.0
        self.wrt_ready_rate = 1.0
        self.ar_accepted = 0
        self.aw_accepted = 0
        self.r_beats = []
        self.b_stalls = 0
        self.r_stalls = 0
        self.req_stalls = 0
        self.wrt_stalls = 0
        self.peak_mshrs = 0
        self.peak_reads = 0
        self.w_early = deque()
        self.wrt_slots = []
        self.wrt_header = None
        self.unsent_writes = defaultdict(deque)
        self.write_records = []
        self.writes_on_link = {}
        self.dat_stalls = []
        self.dat = InboundChannel(dut, "s_dat_", True)
        self.rsp = InboundChannel(dut, "s_rsp_", False)
        self.stats = PortStatistics()
        self.stats_at_idle = self.stats.snapshot()
        self.granules_since_idle = {0}
        self.w_gate = None
        self.aw_offer_open = False
        self.b_valid_since = None
        self.answer_before = False
        self.answer_meetings = Counter()

        bus = AxiBus.from_prefix(dut, "s_axi")
        self.axi = AxiMaster(bus, dut.clk, dut.rst_n, reset_active_level=False)
        for name in ("cocotb.rk_gpu_port.s_axi", "cocotb.rk_gpu_port"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.axi.read_if.log.setLevel(logging.WARNING)
        self.axi.write_if.log.setLevel(logging.WARNING)

        self.outputs = {
            "ar": HeldValid("s_axi_ar", dut.s_axi_arvalid, dut.s_axi_arready, []),
            "r": HeldValid("s_axi_r", dut.s_axi_rvalid, dut.s_axi_rready,
                           [dut.s_axi_rid, dut.s_axi_rdata, dut.s_axi_rresp, dut.s_axi_rlast]),
            "b": HeldValid("s_axi_b", dut.s_axi_bvalid, dut.s_axi_bready, [dut.s_axi_bid, dut.s_axi_bresp]),
            "req": HeldValid("m_req", dut.m_req_valid, dut.m_req_ready, [dut.m_req_header]),
            "wrt": HeldValid("m_wrt", dut.m_wrt_valid, dut.m_wrt_ready,
                             [dut.m_wrt_header, dut.m_wrt_data, dut.m_wrt_count, dut.m_wrt_last]),
        }

    # set-up

    async def start(self, link=True):
        dut = self.dut
        dut.rst_n.value = 0
        dut.link_up.value = 0
        dut.link_down.value = 0
        dut.cfg_granule.value = self.granule
        self.host.granules = {self.granule}
        dut.m_req_ready.value = 0
        dut.m_wrt_ready.value = 0
        dut.s_flush_valid.value = 0
        dut.s_flush_line.value = 0
        dut.s_flush_size.value = 0
        dut.s_flush_release.value = 0
        self.dat.clear()
        self.rsp.clear()
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self._cycles())
        await self.reset()
        if link:
            await self.bring_up()

    async def reset(self, cycles=6, first_read=None):
        """Hold the port in reset; every model forgets what was outstanding. `first_read`
        (address, length, arid) is queued so that its AR is offered as reset ends."""
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.link_up = 0
        self.link_up_changed = self.cycle
        await ClockCycles(self.dut.clk, cycles)
        self.model.device_reset()
        self.model.link_state = "down"
        self.links.reset()
        self.host.reset()
        self.dat.clear()
        self.rsp.clear()
        self.w_early.clear()
        self.wrt_slots = []
        self.wrt_header = None
        self.unsent_writes.clear()
        self.writes_on_link.clear()
        for output in self.outputs.values():
            output.reset()
        self.ar_accepted = 0
        self.aw_accepted = 0
        self.stats = PortStatistics()
        self.stats_at_idle = self.stats.snapshot()
        self.granules_since_idle = {self.granule}
        self.aw_offer_open = False
        self.b_valid_since = None
        self.stale_reads = {}
        self.stale_lines_read = set()
        if first_read is not None:
            self._offer_first_read(*first_read)
        self.dut.rst_n.value = 1
        self.link_down_pulse = True

    async def bring_up(self, cycles=8):
        await ClockCycles(self.dut.clk, cycles)
        self.link_up = 1
        self.link_up_changed = self.cycle
        self.model.link_restored(self.cycle)
        await ClockCycles(self.dut.clk, LINK_SETTLE_CYCLES)

    async def take_link_down(self):
        """Peer reset: wait for a packet boundary on the inbound channels, then drop the link."""
        self.quiesce = True
        while self.dat.busy or self.rsp.busy:
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        self.link_up = 0
        self.link_up_changed = self.cycle
        self.link_down_pulse = True
        self._link_fell()
        self.quiesce = False

    def drop_link(self, when=None):
        """Take the link down in the first cycle, once the answer channels are driven, in which `when()`
        holds (the next cycle without it), with no wait for a packet boundary. An answer offered in that
        cycle may be taken, and the rest of a packet still offered is dropped in the next cycle, as the
        link port does."""
        self.drop_when = when or (lambda: True)

    def _link_fell(self):
        self.model.link_disrupted()
        self.model.link_state = "down"
        self._writes_at_link_down()
        newest = {}
        for requests in self.host.read_tags.values():
            for request in requests:
                if request.line not in newest or request.cycle > newest[request.line].cycle:
                    newest[request.line] = request
        self.stale_reads = {line: (request.tag, list(self.model.open_reads.get(line, ())))
                            for line, request in newest.items()}
        self.stale_lines_read = set()
        self.links.link_down()
        self.host.link_down()

    def set_granule(self, code):
        self.granule = code
        self.dut.cfg_granule.value = code
        self.model.granule = code
        self.granules_since_idle.add(code)
        self.coverage.granule = code
        self.host.granules.add(code)

    def axi_pauses(self, ar=0.0, aw=0.0, w=0.0, r=0.0, b=0.0):
        channels = (
            (self.axi.read_if.ar_channel, ar),
            (self.axi.write_if.aw_channel, aw),
            (self.axi.write_if.w_channel, w),
            (self.axi.read_if.r_channel, r),
            (self.axi.write_if.b_channel, b),
        )
        for channel, rate in channels:
            channel.set_pause_generator(pauses(self.rng, rate) if rate else None)
            # Removing a generator leaves its last value in place
            if not rate:
                channel.pause = False

    # stimulus

    def read(self, address, length, arid, burst=AxiBurstType.INCR, size=6):
        return self.axi.init_read(address, length, arid=arid, burst=burst, size=size)

    def write(self, address, data, awid, burst=AxiBurstType.INCR, size=6):
        return self.axi.init_write(address, bytes(data), awid=awid, burst=burst, size=size)

    def _offer_first_read(self, address, length, arid):
        """Drive an AR straight onto the bus as reset ends. The AXI master's AR source
        leaves a waiting valid alone and drops it once taken, and collects the beats."""
        dut = self.dut
        beats = (length + address % 64 + 63) // 64
        dut.s_axi_arid.value = arid
        dut.s_axi_araddr.value = address
        dut.s_axi_arlen.value = beats - 1
        dut.s_axi_arsize.value = 6
        dut.s_axi_arburst.value = int(AxiBurstType.INCR)
        dut.s_axi_arvalid.value = 1
        reader = self.axi.read_if
        reader.active_id[arid] += 1
        reader.in_flight_operations += 1
        reader._idle.clear()
        command = AxiReadRespCmd(address, length, 6, beats, 0, [beats], Event())
        reader.tag_context_manager.start_cmd(arid, command)

    def raw_read(self, arid, address, arlen, arsize, burst):
        """An AR that the AXI master refuses to form (size over the bus width); its beats are still collected."""
        reader = self.axi.read_if
        ar = reader.ar_channel._transaction_obj()
        ar.arid = arid
        ar.araddr = address
        ar.arlen = arlen
        ar.arsize = arsize
        ar.arburst = int(burst)
        reader.active_id[arid] += 1
        reader.in_flight_operations += 1
        reader._idle.clear()
        event = Event()
        command = AxiReadRespCmd(address, (arlen + 1) << min(arsize, 6), min(arsize, 6), arlen + 1, 0, [arlen + 1], event)
        reader.tag_context_manager.start_cmd(arid, command)
        cocotb.start_soon(reader.ar_channel.send(ar))
        return event

    # completion

    def check(self):
        if self.error is not None:
            raise self.error

    async def wait_cycles(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.check()

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            await RisingEdge(self.dut.clk)
            self.check()
            if self.cycle - start > limit:
                raise CheckError(f"cycle {self.cycle}: {what} not reached within {limit} cycles "
                                 f"({self.ar_accepted} AR and {self.aw_accepted} AW accepted)")

    async def drain(self, issued_reads, issued_writes, limit=20000):
        """Wait until every issued burst has been accepted and answered, then for the MSHRs to retire."""
        await self.wait_for(lambda: self.ar_accepted >= issued_reads and self.aw_accepted >= issued_writes
                            and self.model.outstanding() == 0 and self.axi.read_if.idle()
                            and self.axi.write_if.idle(), limit, "drain")
        if self.host.held:
            raise CheckError(f"{len(self.host.held)} held answers were never released")
        await self.wait_cycles(20)
        self.host.granules = {self.granule}
        if self.host.outstanding():
            raise CheckError(f"cycle {self.cycle}: {self.host.outstanding()} link requests still outstanding at idle")
        mshrs = value(self.dut.mshr_count)
        if mshrs != 0:
            raise CheckError(f"cycle {self.cycle}: mshr_count {mshrs} with nothing outstanding")
        if self.ar_accepted != issued_reads or self.aw_accepted != issued_writes:
            raise CheckError(f"accepted {self.ar_accepted} AR and {self.aw_accepted} AW for "
                             f"{issued_reads} and {issued_writes} issued")
        self.check_statistics()
        self.summary()

    def check_statistics_exact(self):
        """stat_read and stat_write against every AR and AW taken since reset, whatever their answer."""
        stats = self.stats
        if stats.read != self.ar_accepted or stats.write != self.aw_accepted:
            raise CheckError(f"cycle {self.cycle}: stat_read {stats.read} and stat_write {stats.write} pulses "
                             f"for {self.ar_accepted} AR ({stats.rejected_reads} rejected, {stats.reads_link_down} "
                             f"with the link down) and {self.aw_accepted} AW ({stats.rejected_writes} rejected) "
                             f"taken since reset")

    def check_statistics(self):
        """At an idle point: exact AR and AW counts since reset, and what the link traffic since the
        last idle point allows for the other statistics."""
        stats = self.stats
        if stats.rejected_reads or stats.rejected_writes or stats.reads_link_down:
            # statistics_error_bursts checks the exact count where bursts are answered without the link
            legal_reads = self.ar_accepted - stats.rejected_reads - stats.reads_link_down
            legal_writes = self.aw_accepted - stats.rejected_writes
            if not (legal_reads <= stats.read <= self.ar_accepted and legal_writes <= stats.write <= self.aw_accepted):
                raise CheckError(f"cycle {self.cycle}: stat_read {stats.read} and stat_write {stats.write} pulses "
                                 f"for {self.ar_accepted} AR ({stats.rejected_reads} rejected, "
                                 f"{stats.reads_link_down} with the link down) and "
                                 f"{self.aw_accepted} AW ({stats.rejected_writes} rejected) taken since reset")
        else:
            self.check_statistics_exact()
        if not stats.followups_certain <= stats.followup <= stats.followups_possible:
            raise CheckError(f"cycle {self.cycle}: stat_followup {stats.followup} pulses, expected from "
                             f"{stats.followups_certain} to {stats.followups_possible} for the ReadSectors sent")
        if stats.read_merged > stats.good_reads - stats.first_requests_certain:
            raise CheckError(f"cycle {self.cycle}: stat_read_merged {stats.read_merged} pulses for "
                             f"{stats.good_reads} legal reads and {stats.first_requests_certain} MSHRs opened")
        interval = stats.since(self.stats_at_idle)
        if interval["discard_cycles"] > interval["read_data"]:
            raise CheckError(f"cycle {self.cycle}: stat_sectors_discarded nonzero in {interval['discard_cycles']} "
                             f"cycles for {interval['read_data']} ReadData received")
        if interval["discarded"] > interval["read_data_spare"]:
            raise CheckError(f"cycle {self.cycle}: {interval['discarded']} sectors discarded, but the "
                             f"{interval['read_data']} ReadData received had only {interval['read_data_spare']} "
                             f"beyond one sector each")
        # Requests at a 16-byte granule hold only sectors that some read asked for
        if self.granules_since_idle == {0} and interval["discarded"]:
            raise CheckError(f"cycle {self.cycle}: {interval['discarded']} sectors discarded at a 16-byte granule")
        self.stats_at_idle = stats.snapshot()
        self.granules_since_idle = {self.granule}

    def summary(self):
        model = self.model
        self.log.info(
            f"cycle {self.cycle}: {model.reads_done} reads ({model.slverr_reads} SLVERR, {model.rejected_reads} rejected), "
            f"{model.writes_done} writes ({model.slverr_writes} SLVERR), {self.host.read_requests} ReadSectors, "
            f"{self.host.write_requests} WriteSectors, {self.links.read_answers} read answers, "
            f"{self.links.sectors_delivered} sectors, peak {self.peak_mshrs} MSHRs and {self.peak_reads} open reads")

    # per-cycle loop

    async def _cycles(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            try:
                self._drive()
                await ReadOnly()
                self._sample()
            except CheckError as error:
                if self.error is None:
                    self.error = error
                    self.log.error(str(error))
                return
            except Exception as error:
                if self.error is None:
                    self.error = CheckError(f"cycle {self.cycle}: testbench fault {error!r}")
                    self.log.exception("testbench fault")
                return

    def _drive(self):
        dut = self.dut
        dut.link_up.value = self.link_up
        dut.link_down.value = int(self.link_down_pulse)
        self.link_down_pulse = False
        dut.m_req_ready.value = int(self.req_ready_rate >= 1.0 or self.rng.random() < self.req_ready_rate)
        dut.m_wrt_ready.value = int(self.wrt_ready_rate >= 1.0 or self.rng.random() < self.wrt_ready_rate)
        if self.in_reset:
            return
        if self.drop_channels:
            self.dat.clear()
            self.rsp.clear()
            self.drop_channels = False
        self.host.due(self.cycle)
        self.dat.drive(self.rng, self.host.dat_queue, self.quiesce)
        self.rsp.drive(self.rng, self.host.rsp_queue, self.quiesce)
        if self.drop_when is not None and self.link_up and self.drop_when():
            self.drop_when = None
            self.drop_cycle = self.cycle
            self.link_up = 0
            self.link_up_changed = self.cycle
            dut.link_up.value = 0
            dut.link_down.value = 1

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        if not value(dut.rst_n):
            self.in_reset = True
            self.reset_cycles += 1
            if self.reset_cycles > 1:
                for name in ("s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
                             "m_req_valid", "m_wrt_valid", "s_dat_ready", "s_rsp_ready"):
                    if value(getattr(dut, name)):
                        raise CheckError(f"cycle {cycle}: {name} high in reset")
            self.answer_before = False
            return
        if self.in_reset and value(dut.s_axi_arvalid):
            self.coverage.event("access_first_cycle_after_reset")
        self.in_reset = False
        self.reset_cycles = 0
        progress = False
        if value(dut.link_down):
            self.link_down_seen = cycle
        if value(dut.link_up) and not self.link_up_before:
            self.link_up_seen = cycle
        self.link_up_before = value(dut.link_up)

        self._sample_statistics(cycle)
        self._sample_answers()

        # AXI address channels
        if self.outputs["ar"].sample(cycle):
            progress = True
            self._ar(cycle)
        if value(dut.s_axi_awvalid):
            if not self.aw_offer_open and self.w_gate is not None:
                self.w_gate.offered(cycle, value(dut.s_axi_awlen) + 1)
            self.aw_offer_open = not value(dut.s_axi_awready)
        if value(dut.s_axi_awvalid) and value(dut.s_axi_awready):
            progress = True
            self._aw(cycle)
        if value(dut.s_axi_wvalid) and value(dut.s_axi_wready):
            progress = True
            self.w_early.append((value(dut.s_axi_wdata), value(dut.s_axi_wstrb), value(dut.s_axi_wlast), cycle))
            if self.w_gate is not None:
                self.w_gate.taken += 1
        while self.w_early and self.model.write_data_queue:
            wdata, wstrb, wlast, w_cycle = self.w_early.popleft()
            record = self.model.write_data_queue[0]
            self.model.w(cycle, wdata, wstrb, wlast)
            if len(record.beats) == record.burst.beats:
                record.last_w_cycle = w_cycle
        if self.w_gate is not None:
            self.w_gate.update(cycle, self.axi.write_if.w_channel)

        # AXI responses
        if value(dut.s_axi_rvalid) and not value(dut.s_axi_rready):
            self.r_stalls += 1
            if self.r_stalls == 1:
                self.coverage.event("r_backpressure")
        if self.outputs["r"].sample(cycle):
            progress = True
            self.r_beats.append(cycle)
            self.model.r(cycle, value(dut.s_axi_rid), value(dut.s_axi_rdata), value(dut.s_axi_rresp),
                         value(dut.s_axi_rlast))
        if value(dut.s_axi_bvalid) and not value(dut.s_axi_bready):
            self.b_stalls += 1
            if self.b_stalls == 1:
                self.coverage.event("b_backpressure")
        b_record = None
        if value(dut.s_axi_bvalid) and self.b_valid_since is None:
            self.b_valid_since = cycle
        if self.outputs["b"].sample(cycle):
            progress = True
            bid = value(dut.s_axi_bid)
            bresp = value(dut.s_axi_bresp)
            queue = self.model.writes.get(bid)
            if queue:
                last_w = getattr(queue[0], "last_w_cycle", None)
                if last_w is None or last_w >= self.b_valid_since:
                    raise CheckError(f"cycle {cycle}: B of write {queue[0].number} ID {bid:#x} raised at cycle "
                                     f"{self.b_valid_since}, last W beat taken at cycle {last_w}")
            if queue and queue[0].accepted and bresp == defs.RESP_OKAY:
                b_record = queue[0]
            self.model.b(cycle, bid, bresp)
            self.b_valid_since = None

        # link requests
        if value(dut.m_req_valid) and not value(dut.m_req_ready):
            self.req_stalls += 1
            if self.req_stalls == 1:
                self.coverage.event("req_backpressure")
        if self.outputs["req"].sample(cycle):
            progress = True
            header = Header.decode(value(dut.m_req_header))
            self._request_statistics(header)
            if self.link_up and header.opcode == defs.OP_READ_SECTORS:
                self.links.to_host(cycle, Packet(header, kind=defs.KIND_REQ))
            self.host.read_sectors(cycle, header, self.link_up)
        if value(dut.m_wrt_valid) and not value(dut.m_wrt_ready):
            self.wrt_stalls += 1
            if self.wrt_stalls == 1:
                self.coverage.event("wrt_backpressure")
        if self.outputs["wrt"].sample(cycle):
            progress = True
            self._wrt_beat(cycle)

        # link answers
        if value(dut.s_dat_valid) and not value(dut.s_dat_ready):
            self.dat_stalls.append(cycle)
        done = self.dat.taken()
        if done is not None:
            header, request, slots = done
            if header.opcode == defs.OP_READ_DATA:
                self.stats.read_data += 1
                self.stats.read_data_spare += defs.popcount(header.mask) - 1
            self.host.answered(request)
            self.links.to_device(cycle, Packet(header, list(slots), kind=defs.KIND_DAT))
            progress = True
        done = self.rsp.taken()
        if done is not None:
            header, request = done
            self.host.answered(request)
            self.links.to_device(cycle, Packet(header, kind=defs.KIND_RSP))
            if header.opcode == defs.OP_READ_ERROR:
                self._read_error(cycle, request)
            if header.opcode == defs.OP_WRITE_DONE:
                record = self.writes_on_link.pop(header.tag, None)
                if record is not None:
                    record.write_done = True
            progress = True
        if self.drop_cycle == cycle:
            self._link_fell()
            self.drop_channels = True
        if b_record is not None and not b_record.write_done:
            raise CheckError(f"cycle {cycle}: write {b_record.number} ID {b_record.id:#x} got B OKAY before its WriteDone")

        reads_open = sum(len(q) for q in self.model.reads.values())
        self.peak_reads = max(self.peak_reads, reads_open)
        if progress:
            self.progress_cycle = cycle
        elif cycle - self.progress_cycle > self.watchdog_cycles and (
                self.model.outstanding() or self.host.outstanding()):
            raise CheckError(f"cycle {cycle}: watchdog, no progress for {self.watchdog_cycles} cycles with "
                             f"{self.model.outstanding()} AXI bursts and {self.host.outstanding()} link requests open")

    def _sample_answers(self):
        """ReadData and ReadError answers as the coalescer takes them, on its two answer ports."""
        dut = self.dut
        data = value(dut.ans_valid)
        if value(dut.err_valid):
            if data and value(dut.ans_mshr) == value(dut.err_mshr):
                self.answer_meetings["read_data_and_error_one_mshr"] += 1
                self.coverage.event("read_data_and_error_one_mshr")
            if data and self.answer_before:
                self.answer_meetings["read_error_in_data_stream"] += 1
                self.coverage.event("read_error_in_data_stream")
        self.answer_before = data

    def _sample_statistics(self, cycle):
        dut = self.dut
        stats = self.stats
        stats.read += value(dut.stat_read)
        stats.read_merged += value(dut.stat_read_merged)
        stats.followup += value(dut.stat_followup)
        stats.write += value(dut.stat_write)
        discarded = value(dut.stat_sectors_discarded)
        if discarded:
            self.coverage.event("sectors_discarded")
            stats.discarded += discarded
            stats.discard_cycles += 1
        mshrs = value(dut.mshr_count)
        if mshrs > MSHRS:
            raise CheckError(f"cycle {cycle}: mshr_count {mshrs} over {MSHRS}")
        # every tag with a request or write on the link holds its MSHR
        busy = len(set(self.host.read_tags) | self.host.write_tags)
        if mshrs < busy:
            raise CheckError(f"cycle {cycle}: mshr_count {mshrs} with {busy} tags outstanding on the link")
        self.peak_mshrs = max(self.peak_mshrs, mshrs)

    def _request_statistics(self, header):
        """Bounds on follow-ups and MSHR openings from one ReadSectors. A request on a tag with one
        outstanding is a follow-up; one on a tag last used for another line or for a write opens an MSHR."""
        stats = self.stats
        stats.requests += 1
        if self.link_up and self.host.read_tags.get(header.tag):
            stats.followups_certain += 1
        if header.tag in stats.tag_line and stats.tag_line[header.tag] == header.line:
            stats.followups_possible += 1
        else:
            stats.first_requests_certain += 1
        stats.tag_line[header.tag] = header.line

    def _link_state_at_accept(self):
        """(may_fail, must_fail) of a burst accepted now, from the link_up the port sees."""
        settled = self.cycle - self.link_up_changed > LINK_SETTLE_CYCLES
        if self.link_up:
            return (not settled, False)
        return (True, settled)

    def _ar(self, cycle):
        dut = self.dut
        burst = Burst(value(dut.s_axi_araddr), value(dut.s_axi_arlen), value(dut.s_axi_arsize),
                      value(dut.s_axi_arburst))
        self.ar_accepted += 1
        arid = value(dut.s_axi_arid)
        if burst.accepted():
            self.stats.good_reads += 1
            pending = bool(self.memory.order(burst.line).pending)
            self.coverage.epoch(pending)
            if any(request.line == burst.line for requests in self.host.read_tags.values() for request in requests):
                self.coverage.event("read_merged")
            if any(record.burst.line == burst.line for record in self.model.writes.get(arid, [])):
                self.coverage.event("read_after_write_same_id_line")
        else:
            self.stats.rejected_reads += 1
            self.coverage.event("rejected_read")
        record = self.model.ar(cycle, arid, burst)
        may_fail, must_fail = self._link_state_at_accept()
        if burst.accepted():
            if may_fail:
                self.stats.reads_link_down += 1
            record.may_fail = record.may_fail or may_fail
            record.must_fail = must_fail
            if must_fail:
                self.coverage.event("read_while_link_down")
            stale = self.stale_reads.get(burst.line)
            if (not may_fail and stale is not None and any(not other.done for other in stale[1])
                    and cycle + INTAKE_CYCLES < self.link_down_seen + WALK_DELAY_CYCLES + stale[0]):
                self.coverage.event("read_after_return_stale_mshr")
                self.stale_lines_read.add(burst.line)
            if burst.line in self.host.error_lines:
                record.may_fail = True
                record.must_fail = True

    def _aw(self, cycle):
        dut = self.dut
        burst = Burst(value(dut.s_axi_awaddr), value(dut.s_axi_awlen), value(dut.s_axi_awsize),
                      value(dut.s_axi_awburst))
        self.aw_accepted += 1
        record = self.model.aw(cycle, value(dut.s_axi_awid), burst)
        if not burst.accepted():
            self.stats.rejected_writes += 1
            self.coverage.event("rejected_write")
            return
        # A write taken while the link is down is held, so only a link down after it is sent fails it
        record.may_fail = False
        record.must_fail = False
        record.sent_cycle = None
        record.write_done = False
        self.unsent_writes[burst.line].append(record)
        self.write_records.append(record)
        if not self.link_up:
            self.coverage.event("write_held_link_down")

    def _writes_at_link_down(self):
        for queue in self.model.writes.values():
            for record in queue:
                if not record.accepted:
                    continue
                sent = record.sent_cycle is not None
                # A write whose WriteDone came back before the link fell may be answered either way,
                # unless the WriteDone carried an error
                record.must_fail = record.refused or (sent and not record.write_done)
                record.may_fail = record.refused or sent
        self.writes_on_link.clear()

    def _match_write(self, cycle, header, slots):
        """Pair a WriteSectors with the oldest unsent write of its line and check what it carries."""
        waiting = self.unsent_writes.get(header.line)
        if not waiting:
            raise CheckError(f"cycle {cycle}: WriteSectors tag {header.tag} for line {header.line:#x} "
                             f"with no write of that line waiting to be sent")
        record = waiting.popleft()
        what = (f"cycle {cycle}: WriteSectors tag {header.tag} of write {record.number} ID {record.id:#x} "
                f"addr {record.burst.addr:#x}")
        if len(record.beats) != record.burst.beats:
            raise CheckError(f"{what}: sent before its last W beat was taken")
        written = write_bytes(record.burst, record.beats)
        sectors = sorted({offset // defs.SECTOR_BYTES for offset in written})
        mask = sum(1 << sector for sector in sectors)
        partial = len(written) != len(sectors) * defs.SECTOR_BYTES or not written
        if header.mask != mask or bool(header.partial) != partial:
            raise CheckError(f"{what}: mask {header.mask:#04x} partial {int(header.partial)}, "
                             f"expected mask {mask:#04x} partial {int(partial)}")
        if len(slots) != len(sectors) + int(partial):
            raise CheckError(f"{what}: {len(slots)} slots, expected {len(sectors) + int(partial)}")
        data = slots
        if partial:
            enables = sum(1 << offset for offset in written)
            if slots[0] != enables:
                raise CheckError(f"{what}: byte enables {slots[0]:#034x}, expected {enables:#034x}")
            data = slots[1:]
        for index, sector in enumerate(sectors):
            sector_bytes = data[index].to_bytes(defs.SECTOR_BYTES, "little")
            for offset in range(defs.SECTOR_BYTES):
                byte = sector * defs.SECTOR_BYTES + offset
                if byte in written and sector_bytes[offset] != written[byte]:
                    raise CheckError(f"{what}: byte {byte} is {sector_bytes[offset]:#04x}, "
                                     f"expected {written[byte]:#04x}")
        record.sent_cycle = cycle
        if not self.link_up:
            # Taken as the link fell, it was lost in the link port and may fail
            if record.cycle < self.link_up_changed and cycle - self.link_up_changed <= LINK_SETTLE_CYCLES:
                record.may_fail = True
            else:
                raise CheckError(f"{what}: sent while the link is down, where it must be held until the link is up")
        return record

    def _wrt_beat(self, cycle):
        dut = self.dut
        header = value(dut.m_wrt_header)
        count = value(dut.m_wrt_count)
        last = value(dut.m_wrt_last)
        if self.wrt_header is not None and header != self.wrt_header:
            raise CheckError(f"cycle {cycle}: m_wrt header changed inside a packet")
        if count < 1 or count > defs.SLOTS:
            raise CheckError(f"cycle {cycle}: m_wrt count {count}")
        if not last and count != defs.SLOTS:
            raise CheckError(f"cycle {cycle}: m_wrt beat of {count} slots before the last")
        self.wrt_header = header
        data = value(dut.m_wrt_data)
        for index in range(count):
            self.wrt_slots.append((data >> (defs.SLOT_W * index)) & ((1 << defs.SLOT_W) - 1))
        if not last:
            return
        decoded = Header.decode(header)
        self.stats.tag_line[decoded.tag] = None
        slots = self.wrt_slots
        self.wrt_header = None
        self.wrt_slots = []
        record = self._match_write(cycle, decoded, slots)
        request = self.host.write_sectors(cycle, decoded, slots, self.link_up)
        if request is not None:
            self.links.to_host(cycle, Packet(decoded, slots, kind=defs.KIND_WRT))
            self.writes_on_link[decoded.tag] = record
            # A write that the host refuses is never performed, even before its WriteDone comes back
            if request.err:
                self.model.write_refused(record)

    def _read_error(self, cycle, request):
        """Every open read of the line that needs a sector of the failed request may now fail."""
        self.coverage.event("read_error_answer")
        for record in self.model.open_reads.get(request.line, []):
            if record.burst.sector_mask() & request.mask:
                record.may_fail = True
