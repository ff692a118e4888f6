"""Drivers, monitors and the cycle loop of the link port testbench."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import link_cover
from link_model import (BUFFER_ENTRIES, CHANNELS, DAT, DATA_CHANNELS, ChannelScoreboard, DeliveryError, Flit,
                        LaneMonitor, Packet, PacketFactory, SLOTS, SLOT_BITS, SLOT_MASK, header_data_slots)

CLOCK_NS = 2.5
WATCHDOG_CYCLES = 2000
SIDES = ("a", "b")
PEER = {"a": "b", "b": "a"}
LANE_FROM = {"a": "ab", "b": "ba"}

# Lane corruption modes and predicate bits, as in the lane
MODE_OFF, MODE_RATE, MODE_PREDICATE, MODE_SEQ = 0, 1, 2, 3
FEATURE_SEQUENCED = 1 << 0
FEATURE_THREE_PACKETS = 1 << 1
FEATURE_CREDIT = 1 << 2
FEATURE_ACK = 1 << 3
FEATURE_REPLAY_REQ = 1 << 4
FEATURE_INIT = 1 << 5
FEATURE_IDLE = 1 << 6
FEATURE_DATA_HEADER = 1 << 7


class TestbenchError(AssertionError):
    pass


class TxDriver:
    """One transmit channel: offers queued packets, beat by beat, with random gaps."""

    def __init__(self, dut, side, channel):
        self.side = side
        self.channel = channel
        prefix = f"{side}_s_{CHANNELS[channel]}_"
        self.valid = getattr(dut, prefix + "valid")
        self.ready = getattr(dut, prefix + "ready")
        self.header = getattr(dut, prefix + "header")
        self.is_data = channel in DATA_CHANNELS
        if self.is_data:
            self.data = getattr(dut, prefix + "data")
            self.count = getattr(dut, prefix + "count")
            self.last = getattr(dut, prefix + "last")
        self.queue = deque()
        self.gap = 0.0
        self.beat_gap = 0.0
        self.offering = False
        self.beat = 0
        self.beats = None
        self.valid.value = 0
        self.accepted = 0
        self.beat_while_down = False

    def drive(self, rng):
        if self.offering:
            return
        gap = self.beat_gap if self.beat else self.gap
        if not self.queue or (gap and rng.random() < gap):
            self.valid.value = 0
            if self.beat and not self.queue[0].paused:
                self.queue[0].paused = True
                link_cover.event("source_pause_in_packet")
            return
        packet = self.queue[0]
        if self.beat == 0:
            self.header.value = packet.header
            if self.is_data:
                self.beats = packet.beats()
        if self.is_data:
            count, data, last = self.beats[self.beat]
            self.data.value = data
            self.count.value = count
            self.last.value = int(last)
        self.valid.value = 1
        self.offering = True

    def transferred(self, down):
        """Sample in the read-only phase: returns (packet, whether any beat went while down) after its last beat."""
        if not self.offering or not int(self.ready.value):
            return None, False
        self.offering = False
        self.beat_while_down |= down
        if self.is_data and self.beat + 1 < len(self.beats):
            self.beat += 1
            return None, False
        self.beat = 0
        self.accepted += 1
        while_down, self.beat_while_down = self.beat_while_down, False
        return self.queue.popleft(), while_down

    def abandon(self):
        """At a reset of its own port: give up a packet cut off after its first beat and return it."""
        if not self.beat:
            return None
        self.offering = False
        self.beat = 0
        self.beat_while_down = False
        return self.queue.popleft()


class RxMonitor:
    """One receive channel: random ready, packet assembly and beat format checks."""

    def __init__(self, dut, side, channel):
        self.side = side
        self.channel = channel
        self.name = f"{side}.m_{CHANNELS[channel]}"
        prefix = f"{side}_m_{CHANNELS[channel]}_"
        self.valid = getattr(dut, prefix + "valid")
        self.ready = getattr(dut, prefix + "ready")
        self.header = getattr(dut, prefix + "header")
        self.is_data = channel in DATA_CHANNELS
        if self.is_data:
            self.data = getattr(dut, prefix + "data")
            self.count = getattr(dut, prefix + "count")
            self.last = getattr(dut, prefix + "last")
        self.ready_rate = 1.0
        self.stalled = False
        self.budget = 0
        self.ready_now = 0
        self.current = None
        self.ready.value = 0
        self.waited = 0

    def drive(self, rng):
        if self.stalled:
            ready = int(self.budget > 0)
        else:
            ready = int(self.ready_rate >= 1.0 or rng.random() < self.ready_rate)
        if ready != self.ready_now:
            self.ready.value = ready
            self.ready_now = ready

    def sample(self):
        """Returns (valid, packet or None); raises on a malformed beat."""
        if not int(self.valid.value):
            return False, None
        if not self.ready_now:
            self.waited += 1
            return True, None
        header = int(self.header.value)
        if not self.is_data:
            self.budget = max(self.budget - 1, 0)
            return True, Packet(self.channel, header)
        count = int(self.count.value)
        last = int(self.last.value)
        data = int(self.data.value)
        if self.current is None:
            self.current = Packet(self.channel, header)
        elif header != self.current.header:
            raise TestbenchError(f"{self.name}: header changed inside a packet")
        if not 1 <= count <= SLOTS:
            raise TestbenchError(f"{self.name}: beat count {count}")
        for index in range(count):
            self.current.slots.append((data >> (SLOT_BITS * index)) & SLOT_MASK)
        total = header_data_slots(header)
        have = len(self.current.slots)
        if have > total or (have == total) != bool(last) or (not last and count != SLOTS):
            raise TestbenchError(f"{self.name}: beat of {count} slots, last {last}, {have} of {total} slots")
        if not last:
            return True, None
        packet, self.current = self.current, None
        self.budget = max(self.budget - 1, 0)
        return True, packet

    def clear_cut(self):
        """Drop a partly received packet."""
        if self.current is not None:
            link_cover.event("rx_packet_cut")
        self.current = None


class Side:
    def __init__(self, dut, name):
        self.name = name
        self.rst = getattr(dut, f"rst_{name}_n")
        self.link_up = getattr(dut, f"{name}_link_up")
        self.link_down = getattr(dut, f"{name}_link_down")
        self.stat_crc_error = getattr(dut, f"{name}_stat_crc_error")
        self.stat_flit_rx = getattr(dut, f"{name}_stat_flit_rx")
        self.stat_replay = getattr(dut, f"{name}_stat_replay")
        self.tx = [TxDriver(dut, name, channel) for channel in range(5)]
        self.rx = [RxMonitor(dut, name, channel) for channel in range(5)]
        self.phy_valid = getattr(dut, f"{LANE_FROM[name]}_tx_valid")
        self.reset_value = 0
        self.reset_cycles = 0
        self.up = 0
        self.link_down_pulses = 0
        self.crc_errors = 0
        self.flits_rx = 0
        self.replays = 0
        self.dropped_while_down = 0
        self.cut_by_reset = 0
        self.offered_first_cycle = []
        self.dropped = set()
        self.rst_seen_low = False
        self.released = False
        # up since before a reset of the peer, so what it takes now is stale
        self.stale = False


class Lane:
    def __init__(self, dut, name):
        self.name = name
        self.tx_valid = getattr(dut, f"{name}_tx_valid")
        self.tx_flit = getattr(dut, f"{name}_tx_flit")
        self.rx_valid = getattr(dut, f"{name}_rx_valid")
        self.rx_flit = getattr(dut, f"{name}_rx_flit")
        self.rx_corrupted = getattr(dut, f"{name}_rx_corrupted")
        self.rx_features = getattr(dut, f"{name}_rx_features")
        self.corrupted_count = getattr(dut, f"{name}_corrupted_count")
        self.controls = {field: getattr(dut, f"{name}_{field}")
                         for field in ("delay", "inject_mode", "inject_rate", "inject_predicate", "inject_limit",
                                       "inject_seed", "inject_seq")}
        self.monitor = LaneMonitor(name)
        self.corrupted_arrivals = 0
        self.corrupted_features = 0
        self.delay = 0
        self.sent_at = {}
        # packets carried by each corrupted sequenced flit, as the lane monitor listed them
        self.corrupted_contents = []
        self.dropped_arrivals = 0
        self.idle_arrivals = 0
        self.acks_in_dropped = 0


class LinkEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sides = {name: Side(dut, name) for name in SIDES}
        self.lanes = {"ab": Lane(dut, "ab"), "ba": Lane(dut, "ba")}
        self.factories = {name: PacketFactory(self.rng, name) for name in SIDES}
        self.boards = {name: [ChannelScoreboard(f"{name}>{PEER[name]}.{CHANNELS[c]}") for c in range(5)]
                       for name in SIDES}
        self.cycle = 0
        self.idle_cycles = 0
        self.failure = None
        self.lossy = False
        self.writes = []
        self.cycle_hooks = []
        self.watchdog = WATCHDOG_CYCLES
        # Until a lane is armed to corrupt, no flit may ask for a replay and no error or replay may be counted.
        self.error_free = True
        # packets by header, so a lane can tell whether a packet's source paused
        self.sources = {name: {} for name in SIDES}
        for name in SIDES:
            self.lanes[LANE_FROM[name]].monitor.source_of = self.sources[name].get

    # Set-up

    async def start(self, delay_ab=0, delay_ba=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_a_n.value = 0
        dut.rst_b_n.value = 0
        dut.phy_rst_n.value = 0
        for lane, delay in (("ab", delay_ab), ("ba", delay_ba)):
            self.lanes[lane].delay = delay
            controls = self.lanes[lane].controls
            controls["delay"].value = delay
            controls["inject_mode"].value = MODE_OFF
            controls["inject_rate"].value = 0
            controls["inject_predicate"].value = 0
            controls["inject_limit"].value = 0
            controls["inject_seq"].value = 0
            controls["inject_seed"].value = self.rng.getrandbits(32)
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.phy_rst_n.value = 1
        for side in self.sides.values():
            side.reset_value = 0
            side.reset_cycles = 3
        cocotb.start_soon(self._loop())
        await self.wait_up()

    def write(self, handle, value):
        """Write a control at the start of the next cycle."""
        self.writes.append((handle, value))

    def inject(self, lane, mode, count=1, rate=0, predicate=0, seq=0):
        """Arm a lane to corrupt `count` more flits; MODE_SEQ also matches the link word's SEQ."""
        self.error_free = False
        lane = self.lanes[lane]
        controls = lane.controls
        self.write(controls["inject_mode"], mode)
        self.write(controls["inject_seq"], seq)
        self.write(controls["inject_rate"], rate)
        self.write(controls["inject_predicate"], predicate)
        self.write(controls["inject_limit"], int(lane.corrupted_count.value) + count)

    def inject_off(self, lane):
        self.write(self.lanes[lane].controls["inject_mode"], MODE_OFF)

    def reset(self, name, cycles):
        """Hold one port in reset; packets in flight on either side may be lost."""
        side = self.sides[name]
        side.reset_cycles = cycles
        self.lossy = True
        for boards in self.boards.values():
            for board in boards:
                board.mark_lossy()

    # Traffic

    def send(self, name, packet):
        if packet.channel in DATA_CHANNELS:
            self.sources[name][packet.header] = packet
        self.sides[name].tx[packet.channel].queue.append(packet)

    def send_random(self, name, channel, **kwargs):
        packet = self.factories[name].make(channel, **kwargs)
        self.send(name, packet)
        return packet

    def set_rx_ready(self, rate):
        for side in self.sides.values():
            for monitor in side.rx:
                monitor.ready_rate = rate

    def set_tx_gap(self, gap, beat_gap=0.0):
        for side in self.sides.values():
            for driver in side.tx:
                driver.gap = gap
                driver.beat_gap = beat_gap

    def outstanding(self, include_stalled=True):
        total = 0
        for name, side in self.sides.items():
            peer = self.sides[PEER[name]]
            for channel in range(5):
                if not include_stalled and peer.rx[channel].stalled:
                    continue
                total += len(side.tx[channel].queue) + self.boards[name][channel].outstanding()
        return total

    # Waiting

    def check(self):
        if self.failure:
            raise TestbenchError(self.failure)
        for lane in self.lanes.values():
            if lane.monitor.errors:
                raise TestbenchError("; ".join(lane.monitor.errors[:3]))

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

    async def wait_up(self, limit=3000):
        await self.wait_for(lambda: all(side.up and not side.reset_cycles for side in self.sides.values()),
                            limit, "link up on both ports")

    async def drain(self, limit=20000):
        """Wait until every packet that must arrive has, then for the credit-only flits to settle."""
        await self.wait_for(lambda: self.outstanding(include_stalled=False) == 0, limit, "delivery of every packet")
        await self.cycles(200)

    # The cycle loop

    async def _loop(self):
        dut = self.dut
        try:
            while True:
                self._drive()
                await ReadOnly()
                self._sample()
                await RisingEdge(dut.clk)
                self.cycle += 1
        except AssertionError as error:
            self.failure = f"cycle {self.cycle}: {error}"
        except Exception as error:  # noqa: BLE001
            self.failure = f"cycle {self.cycle}: testbench fault {error!r}"

    def _drive(self):
        for handle, value in self.writes:
            handle.value = value
        self.writes.clear()
        for side in self.sides.values():
            value = 0 if side.reset_cycles else 1
            if value != side.reset_value:
                side.rst.value = value
                side.reset_value = value
            for driver in side.tx:
                driver.drive(self.rng)
            for monitor in side.rx:
                monitor.drive(self.rng)

    def _sample(self):
        progress = False
        for name, side in self.sides.items():
            progress |= self._sample_side(name, side)
        for lane in self.lanes.values():
            progress |= self._sample_lane(lane)
        for hook in self.cycle_hooks:
            hook(self)

        if progress or self.outstanding(include_stalled=False) == 0:
            self.idle_cycles = 0
        else:
            self.idle_cycles += 1
            if self.idle_cycles > self.watchdog:
                raise TestbenchError(f"watchdog: no progress for {self.watchdog} cycles with "
                                     f"{self.outstanding(include_stalled=False)} packets outstanding")

        for name, side in self.sides.items():
            if side.reset_cycles:
                side.reset_cycles -= 1
                if not side.reset_cycles:
                    side.released = True
                    for board in self.boards[PEER[name]]:
                        board.mark_stale()
                    self.sides[PEER[name]].stale = True

    def _sample_side(self, name, side):
        progress = False
        in_reset = side.reset_value == 0
        # The first cycle with rst_n low still shows the state from before the clock edge,
        # and the first cycle after it the reset state, so neither is checked.
        settled_reset = in_reset and side.rst_seen_low
        side.rst_seen_low = in_reset
        up = int(side.link_up.value)
        if int(side.link_down.value):
            side.link_down_pulses += 1
            link_cover.event(f"link_down_{name}")
        side.up = up and not in_reset
        if not side.up:
            side.stale = False
        if not in_reset:
            crc_error = int(side.stat_crc_error.value)
            replay = int(side.stat_replay.value)
            side.crc_errors += crc_error
            side.flits_rx += int(side.stat_flit_rx.value)
            side.replays += replay
            if self.error_free and (crc_error or replay):
                raise TestbenchError(f"port {name}: stat_crc_error {crc_error}, stat_replay {replay} "
                                     f"with no flit corrupted")
        first_cycle = side.released
        side.released = False

        if settled_reset:
            if up or int(side.phy_valid.value):
                raise TestbenchError(f"port {name}: link_up or m_phy_valid high in reset")
        elif not in_reset and not first_cycle and not int(side.phy_valid.value):
            raise TestbenchError(f"port {name}: m_phy_valid low out of reset")

        if first_cycle:
            for driver in side.tx:
                if driver.offering:
                    side.offered_first_cycle.append(driver.queue[0])
                    link_cover.event(f"offered_first_cycle_{name}")
        for driver in side.tx:
            if settled_reset and driver.offering and int(driver.ready.value):
                raise TestbenchError(f"port {name}: s_{CHANNELS[driver.channel]}_ready high in reset")
            packet, while_down = driver.transferred(in_reset or not up)
            if in_reset:
                cut = driver.abandon()
                if cut is not None:
                    progress = True
                    side.cut_by_reset += 1
                    side.dropped.add(id(cut))
                    link_cover.event("packet_cut_by_reset")
            if packet is None:
                continue
            progress = True
            link_cover.packet(packet)
            # a packet with any beat taken while the link is down is dropped whole
            if while_down:
                side.dropped_while_down += 1
                side.dropped.add(id(packet))
                link_cover.event("dropped_while_down")
                continue
            board = self.boards[name][packet.channel]
            board.sent(packet, stale=side.stale)
            if self.lossy:
                board.mark_lossy()

        # The packet a receive channel offers in the link_down cycle is dropped, also after some of its
        # beats. A reset cuts a packet off after the beat its first cycle may still carry.
        link_down = int(side.link_down.value)
        for monitor in side.rx:
            if link_down:
                monitor.clear_cut()
                continue
            valid, packet = monitor.sample()
            if in_reset:
                monitor.clear_cut()
            if valid and (settled_reset or (not up and not in_reset)):
                raise TestbenchError(f"{monitor.name}: valid while the link is down or in reset")
            if valid and not monitor.ready_now:
                link_cover.event("rx_backpressure")
            if packet is None:
                continue
            progress = True
            try:
                self.boards[PEER[name]][packet.channel].received(packet)
            except DeliveryError as error:
                raise TestbenchError(str(error)) from None
        return progress

    def _sample_lane(self, lane):
        progress = False
        if int(lane.tx_valid.value):
            raw = int(lane.tx_flit.value)
            sent = Flit.decode(raw)
            if self.error_free and sent.replay_req:
                kind = "an INIT flit" if sent.init else f"flit SEQ {sent.seq}"
                raise TestbenchError(f"lane {lane.name}: {kind} carries REPLAY_REQ (REPLAY_SEQ {sent.replay_seq}) "
                                     f"with no flit corrupted")
            flit = lane.monitor.transmit(self.cycle, raw)
            progress = flit is not None
            lane.sent_at[self.cycle] = raw
            lane.sent_at.pop(self.cycle - 64, None)
        if int(lane.rx_valid.value):
            status = lane.monitor.arrive(int(lane.rx_flit.value), int(lane.rx_corrupted.value))
            if int(lane.rx_corrupted.value):
                lane.corrupted_arrivals += 1
                lane.corrupted_features |= int(lane.rx_features.value)
                original = lane.sent_at.get(self.cycle - lane.delay)
                if original is not None and Flit.decode(original).sequenced:
                    lane.corrupted_contents.append(lane.monitor.contents.get(Flit.decode(original).seq, []))
            else:
                # acknowledgements for this lane travel on the other one
                other = self.lanes["ba" if lane.name == "ab" else "ab"]
                freed = other.monitor.acknowledge(int(lane.rx_flit.value))
                if status == "dropped":
                    lane.dropped_arrivals += 1
                    lane.acks_in_dropped += int(freed > 0)
                elif status == "idle":
                    lane.idle_arrivals += 1
        return progress

    # Final checks

    def close_lossy_window(self):
        self.lossy = False

    def assert_credits_balanced(self):
        """At quiescence every credit consumed on the link has come back."""
        for name, lane in self.lanes.items():
            back = self.lanes["ba" if name == "ab" else "ab"].monitor.returned
            consumed = lane.monitor.consumed
            if list(consumed) != list(back):
                raise TestbenchError(f"lane {name}: slots sent per channel {consumed}, credits returned {back}")

    def assert_statistics(self):
        """Bad-CRC and received-flit pulses match what the lanes delivered."""
        for name, side in self.sides.items():
            lane = self.lanes["ba" if name == "a" else "ab"]
            if side.crc_errors != lane.corrupted_arrivals:
                raise TestbenchError(f"port {name}: {side.crc_errors} stat_crc_error pulses, "
                                     f"{lane.corrupted_arrivals} corrupted flits arrived")
            if side.flits_rx != lane.monitor.first_flits:
                raise TestbenchError(f"port {name}: {side.flits_rx} stat_flit_rx pulses, "
                                     f"{lane.monitor.first_flits} sequenced flits sent to it")

    def summary(self):
        parts = []
        for name, side in self.sides.items():
            delivered = sum(board.delivered for board in self.boards[name])
            lost = sum(board.lost for board in self.boards[name])
            parts.append(f"{name}>{PEER[name]} delivered {delivered} lost {lost}")
        for name, lane in self.lanes.items():
            monitor = lane.monitor
            parts.append(f"lane {name}: {monitor.first_flits} new, {monitor.resends} resent, "
                         f"{lane.corrupted_arrivals} corrupted, max unacked {monitor.max_outstanding}")
        return "; ".join(parts)


def random_traffic(env, packets_per_side, channels=range(5), sizes=None):
    """Queue random packets on the given channels of both ports."""
    for name in SIDES:
        for _ in range(packets_per_side):
            channel = env.rng.choice(list(channels))
            sectors = env.rng.choice(sizes) if sizes and channel in DATA_CHANNELS else None
            env.send_random(name, channel, sectors=sectors)


def queue_answer_stream(env, name, periods):
    """DAT answers of 4, 4, 4 and 1 sectors, over and over, at one port.

    Each is one beat, so the source gives 17 slots in four cycles, more than
    the link takes, and the packer stays backlogged. The period of 17 slots
    moves the one-sector answer by one slot offset each time, so it also
    lands in slots 1 and 2, between the tail of one answer and the head of
    the next.
    """
    for _ in range(periods):
        for sectors in (4, 4, 4, 1):
            env.send_random(name, DAT, sectors=sectors)


async def check_buffer_fill(env, sender, channels):
    """Stall the receivers of `channels` and fill them from `sender`.

    The link must carry exactly the receive buffer's entries before it stops,
    and nothing may be lost once the receivers drain.
    """
    receiver = env.sides["b" if sender == "a" else "a"]
    for channel in channels:
        receiver.rx[channel].stalled = True
    queued = {}
    for channel in channels:
        entries = 0
        packets = []
        while entries < BUFFER_ENTRIES[channel] + 40:
            packet = env.send_random(sender, channel)
            packets.append(packet)
            entries += packet.link_slots
        queued[channel] = packets
    lane = env.lanes["ab" if sender == "a" else "ba"]
    start = list(lane.monitor.consumed)
    still = 0
    last = list(start)
    while still < 400:
        await env.cycles(1)
        now = list(lane.monitor.consumed)
        still = still + 1 if now == last else 0
        last = now
    for channel in channels:
        crossed = last[channel] - start[channel]
        buffer = BUFFER_ENTRIES[channel]
        # slots of the whole packets that fit, in order
        fits = 0
        for packet in queued[channel]:
            if fits + packet.link_slots > buffer:
                break
            fits += packet.link_slots
        if crossed != fits:
            raise TestbenchError(f"{sender}>{CHANNELS[channel]}: {crossed} slots crossed the link into a stalled "
                                 f"receiver, expected {fits} of a {buffer}-entry buffer")
    for channel in channels:
        receiver.rx[channel].stalled = False
    link_cover.event("credit_balance")
