"""Handler, link port and host models around the remote filter, and the cycle loop."""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import filter_cover
from filter_model import (CLEAR_SLACK, GRANTED, LOOKUP_LATENCY, PARKED, RECALL_TRACKERS, RESULT_NAMES, FilterError,
                          FilterModel, Lookup, region_of)

CLOCK_NS = 2.5
WATCHDOG_CYCLES = 3000
TRACKERS = 128
WRITE_ONLY_TRACKERS = 16
READ_TRACKERS = TRACKERS - WRITE_ONLY_TRACKERS
WAKE_LIMIT = 32 + 4 * RECALL_TRACKERS
LATE_CLEAR_CYCLES = 8
BRING_UP_CYCLES = 24

READY_VALID_OUTPUTS = ("s_lookup_ready", "s_hop_ready", "s_drain_ready", "m_lookup_valid", "m_hop_valid",
                       "m_wake_valid", "m_snap_valid", "m_recall_valid", "m_drain_done")
PULSES = ("stat_recall", "stat_recall_done", "stat_victim_wait", "stat_parked", "evt_protocol_error")


class TestbenchError(AssertionError):
    pass


@dataclass
class Answer:
    tracker: int
    region: int
    granted: int
    taken: int = -1
    sent: int = -1
    orphan: bool = False


@dataclass
class Request:
    line: int
    write: bool = False
    tracker: int = -1
    results: list = None
    done: bool = False
    granted: int = -1

    def __post_init__(self):
        self.results = []


class Tracker:
    def __init__(self, index):
        self.index = index
        self.state = "idle"
        self.request = None
        self.parked_set = -1
        self.release = 0
        self.answer = None
        self.orphan = False


class Handler:
    """The host-request handler as the filter sees it: one operation per tracker, park, replay and answer."""

    def __init__(self, env):
        self.env = env
        self.trackers = [Tracker(index) for index in range(TRACKERS)]
        self.requests = deque()
        self.offers = deque()
        self.offering = None
        self.answers = deque()
        self.marked = {}
        self.by_region = {}
        self.answer_delay = (2, 30)
        self.offer_gap = 0.0

    def reset(self):
        self.__init__(self.env)

    def busy(self):
        return any(tracker.state != "idle" for tracker in self.trackers) or bool(self.requests)

    def free_tracker(self, write):
        candidates = self.trackers if write else self.trackers[:READ_TRACKERS]
        if write:
            candidates = self.trackers[READ_TRACKERS:] + self.trackers[:READ_TRACKERS]
        for tracker in candidates:
            if tracker.state == "idle":
                return tracker
        return None

    def dispatch(self):
        while self.requests:
            request = self.requests[0]
            tracker = self.free_tracker(request.write)
            if tracker is None:
                return
            self.requests.popleft()
            tracker.state = "offer"
            tracker.request = request
            tracker.orphan = False
            request.tracker = tracker.index
            self.offers.append(tracker)

    def drive_hop(self, dut, rng):
        if self.offering is None and self.offers and rng.random() >= self.offer_gap:
            self.offering = self.offers.popleft()
        if self.offering is None:
            dut.s_hop_valid.value = 0
            return
        request = self.offering.request
        dut.s_hop_valid.value = 1
        dut.s_hop_tracker.value = self.offering.index
        dut.s_hop_line.value = request.line
        dut.s_hop_write.value = int(request.write)

    def blocked(self):
        value = 0
        for tag, answers in self.marked.items():
            if any(answer.taken < 0 and not answer.orphan for answer in answers):
                value |= 1 << tag
        return value

    def result(self, tracker_index, result, cycle, rng):
        tracker = self.trackers[tracker_index]
        request = tracker.request
        request.results.append(result)
        if tracker.orphan:
            tracker.state = "idle"
            request.done = True
            return
        if result == PARKED:
            tracker.state = "parked"
            tracker.parked_set = self.env.model.set_of_line(request.line)
            return
        region = region_of(request.line)
        if result == GRANTED:
            request.granted = cycle
        answer = Answer(tracker_index, region if result == GRANTED else -1, cycle)
        if result == GRANTED:
            self.by_region.setdefault(region, []).append(answer)
        tracker.answer = answer
        tracker.state = "hold"
        tracker.release = cycle + rng.randint(*self.answer_delay)

    def wake(self, set_index):
        woken = 0
        for tracker in self.trackers:
            if tracker.state == "parked" and tracker.parked_set == set_index:
                tracker.state = "offer"
                self.offers.append(tracker)
                woken += 1
        return woken

    def snap(self, tag, region):
        self.marked[tag] = [tracker.answer for tracker in self.trackers
                            if tracker.answer is not None and tracker.answer.region == region
                            and tracker.answer.taken < 0 and not tracker.answer.orphan]
        return bool(self.marked[tag])

    def ready_answers(self, cycle):
        for tracker in self.trackers:
            if tracker.state == "hold" and cycle >= tracker.release:
                tracker.state = "answer"
                self.answers.append(tracker)

    def hand_over(self, tracker, cycle):
        tracker.answer.taken = cycle
        tracker.state = "idle"
        tracker.request.done = True
        answer = tracker.answer
        tracker.answer = None
        return answer

    def link_down(self):
        """Every tracker with a host request is orphaned: it finishes locally and sends nothing."""
        for tracker in self.trackers:
            if tracker.answer is not None:
                tracker.answer.orphan = True
            if tracker.state in ("hold", "answer", "parked"):
                tracker.state = "idle"
                tracker.answer = None
                if tracker.request is not None:
                    tracker.request.done = True
            elif tracker.state == "offer":
                if tracker is not self.offering:
                    tracker.state = "idle"
                    tracker.request.done = True
                else:
                    tracker.orphan = True
            elif tracker.state == "wait":
                tracker.orphan = True
        self.offers = deque(tracker for tracker in self.offers if tracker.state == "offer")
        self.answers.clear()
        self.marked.clear()


class FilterEnv:
    def __init__(self, dut, entries):
        self.dut = dut
        self.entries = entries
        self.rng = random.Random(random.getrandbits(32))
        self.model = FilterModel(entries)
        self.handler = Handler(self)
        self.cycle = 0
        self.failure = None
        self.errors = []
        self.started = False

        self.reset_cycles = 0
        self.in_reset = True
        self.reset_seen = 0
        self.link_up = 0
        self.link_down_pulse = 0
        self.bring_up = 0

        self.lookup_offer = None
        self.lookup_queue = deque()
        self.lookup_rate = 0.0
        self.lookup_pool = []
        self.lookup_ident = 0
        self.lookups_open = deque()
        self.lookups_pending = deque()
        self.lookups_checked = 0
        self.lookup_results = []
        self.held_cache = []
        self.held_share = 0.6

        self.link_take_rate = 0.8
        self.link_latency = (2, 6)
        self.link_fifos = (deque(), deque())

        self.recall_ready_rate = 0.8
        self.ack_delay = (4, 60)
        self.hold_acks = False
        self.ack_allow = None
        self.acks = []
        self.ack_now = None
        self.extra_acks = deque()
        # one-edge resets timed on a RecallAck, and a RecallAck offered in a reset cycle
        self.reset_after_ack = False
        self.ack_in_reset = None
        self.recall_offer = None
        self.flush_pulse = 0

        self.drain_offer = None
        self.drains_done = 0

        self.wakes_due = []
        self.counts = dict.fromkeys(PULSES, 0)
        self.wakes = 0
        self.idle_cycles = 0
        self.watchdog = WATCHDOG_CYCLES
        self.hop_accepts = []
        self.recent_hops = deque(maxlen=8)
        self.first_cycle = False
        self.first_cycle_offers = {}
        self.first_cycle_accesses = 0
        self.cycle_hooks = []
        self.reset_faults = {}
        self.late_clear = None
        self.late_clears = 0

    # Set-up

    async def start(self, trusted=True, reset_cycles=5, flush_delay=None):
        """Reset, bring the link up and, unless told otherwise, send DeviceFlushDone.

        A real DeviceFlushDone follows a flush of every host cache, so by default
        it comes once the filter has had a cycle per set to clear its RAM.
        """
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self._drive_idle()
        dut.rst_n.value = 0
        self.reset_cycles = reset_cycles
        cocotb.start_soon(self._loop())
        await self.wait_for(lambda: self.link_up and not self.in_reset, 200, "link up after reset")
        if trusted:
            delay = self.model.sets + 100 if flush_delay is None else flush_delay
            await self.cycles(max(delay - self.cycle, 0))
            self.flush_done()
            await self.cycles(2)

    def _drive_idle(self):
        dut = self.dut
        for name in ("link_up", "link_down", "s_lookup_valid", "s_hop_valid", "s_hop_write", "m_recall_ready",
                     "s_recall_ack_valid", "s_flush_done_valid", "s_drain_valid"):
            getattr(dut, name).value = 0
        dut.s_lookup_line.value = 0
        dut.s_lookup_id.value = 0
        dut.s_hop_tracker.value = 0
        dut.s_hop_line.value = 0
        dut.s_recall_blocked.value = 0
        dut.tx_dat_taken.value = 0
        dut.tx_rsp_taken.value = 0
        dut.tx_dat_sent.value = 0
        dut.tx_rsp_sent.value = 0
        dut.s_recall_ack_tag.value = 0
        dut.s_drain_first.value = 0
        dut.s_drain_limit.value = 0

    # Stimulus

    def request(self, line, write=False):
        request = Request(line, write)
        self.handler.requests.append(request)
        return request

    def lookup(self, line):
        self.lookup_queue.append(line)

    def flush_done(self):
        self.flush_pulse = 1

    def recall_ack(self, tag):
        """A RecallAck the host sends on its own, outside the recall flow (a duplicate)."""
        self.extra_acks.append(tag)

    def drain(self, first, limit):
        self.drain_offer = (first, limit)

    def reset(self, cycles=4):
        self.reset_cycles = cycles
        filter_cover.event("reset_in_traffic")

    def bounce_link(self, down_cycles):
        self.link_up = 0
        self.link_down_pulse = 1
        self.bring_up = down_cycles
        self._link_down()

    def release_acks(self):
        self.hold_acks = False
        for ack in self.acks:
            ack[0] = min(ack[0], self.cycle + self.rng.randint(*self.ack_delay))

    def region_line(self, region, index=0):
        return (region << 3) | index

    def set_regions(self, set_index, count, start=0):
        return [set_index + (start + k) * self.model.sets for k in range(count)]

    # Waiting

    def check(self):
        if self.failure:
            raise TestbenchError(self.failure)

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

    def quiet(self):
        return (not self.handler.busy() and not self.model.recalls and not self.lookups_open
                and not self.lookups_pending and not any(self.link_fifos) and not self.lookup_queue
                and self.lookup_offer is None and self.drain_offer is None and self.model.drain is None)

    async def settle(self, limit=20000):
        saved = self.lookup_rate
        self.lookup_rate = 0.0
        await self.wait_for(self.quiet, limit, "quiescence (every operation answered, every recall acknowledged)")
        await self.cycles(12)
        self.lookup_rate = saved

    def finish(self, name):
        self.check()
        filter_cover.export(name)
        held = sum(1 for _, _, answer in self.lookup_results if answer)
        self.dut._log.info(f"{name}: {self.lookups_checked} lookups checked ({held} host-held), "
                           f"{self.model.counts['recall']} recalls, {self.model.counts['parked']} parked, "
                           f"{self.wakes} wakes, {self.drains_done} drains in {self.cycle} cycles")
        self.check_statistics()
        faults = []
        if self.reset_faults:
            faults.append("high in reset: " + ", ".join(f"{signal} (cycle {cycle})"
                                                         for signal, cycle in self.reset_faults.items()))
        if self.late_clear:
            faults.append(f"{self.late_clears} lookups held after their RecallAck, first: {self.late_clear}")
        if faults:
            raise TestbenchError("; ".join(faults))

    def check_statistics(self):
        dut = self.dut
        model = self.model
        valid = int(dut.filter_valid_count.value)
        if valid != len(model.regions):
            raise TestbenchError(f"filter_valid_count {valid}, model has {len(model.regions)} entries")
        busy = int(dut.recalls_in_flight.value)
        if busy != len(model.recalls):
            raise TestbenchError(f"recalls_in_flight {busy}, model has {len(model.recalls)} busy")
        for pulse, key in (("stat_recall", "recall"), ("stat_recall_done", "recall_done"), ("stat_parked", "parked")):
            if self.counts[pulse] != model.counts[key]:
                raise TestbenchError(f"{pulse} pulsed {self.counts[pulse]} times, expected {model.counts[key]}")
        if self.counts["evt_protocol_error"] != model.duplicate_acks:
            raise TestbenchError(f"evt_protocol_error pulsed {self.counts['evt_protocol_error']} times, "
                                 f"expected {model.duplicate_acks} (one per RecallAck with no recall outstanding)")

    # Cycle loop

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
            self.dut._log.error(self.failure)
        except Exception as error:  # noqa: BLE001
            self.failure = f"cycle {self.cycle}: testbench fault {error!r}"
            self.dut._log.error(self.failure)

    def _drive(self):
        dut = self.dut
        rng = self.rng

        # Reset and link
        if self.reset_cycles:
            if not self.in_reset:
                self._reset_state()
            dut.rst_n.value = 0
            self.in_reset = True
            self.link_up = 0
            dut.link_up.value = 0
            dut.link_down.value = 0
            self._drive_idle_inputs()
            if self.ack_in_reset is not None:
                dut.s_recall_ack_valid.value = 1
                dut.s_recall_ack_tag.value = self.ack_in_reset
                self.ack_in_reset = None
            return
        first_cycle = False
        if self.in_reset:
            self.in_reset = False
            self.model.clear_end = self.cycle + self.model.sets
            first_cycle = True
            self.first_cycle = True
            self.bring_up = BRING_UP_CYCLES
            self.link_down_pulse = 1
            self.started = True
        dut.rst_n.value = 1
        dut.link_down.value = self.link_down_pulse
        self.link_down_pulse = 0
        if not self.link_up and self.bring_up:
            self.bring_up -= 1
            if not self.bring_up:
                self.link_up = 1
        dut.link_up.value = self.link_up

        # Handler side
        self.handler.dispatch()
        self.handler.ready_answers(self.cycle)
        dut.s_recall_blocked.value = self.handler.blocked()
        self.handler.drive_hop(dut, rng)
        # One answer a cycle on each of DAT and RSP, each channel in order
        taken = [0, 0]
        while self.handler.answers and self.link_up and rng.random() < self.link_take_rate:
            channel = rng.randrange(2)
            if taken[channel]:
                break
            tracker = self.handler.answers.popleft()
            answer = self.handler.hand_over(tracker, self.cycle)
            self.link_fifos[channel].append((self.cycle + rng.randint(*self.link_latency), answer))
            taken[channel] = 1
        dut.tx_dat_taken.value = taken[0]
        dut.tx_rsp_taken.value = taken[1]
        for channel, port in enumerate((dut.tx_dat_sent, dut.tx_rsp_sent)):
            fifo = self.link_fifos[channel]
            sent = 0
            limit = rng.randint(0, 4)
            while fifo and sent < limit and fifo[0][0] <= self.cycle:
                fifo.popleft()[1].sent = self.cycle
                sent += 1
            port.value = sent

        # Lookups
        if self.lookup_offer is None:
            line = None
            if self.lookup_queue:
                line = self.lookup_queue.popleft()
            elif self.lookup_rate and rng.random() < self.lookup_rate:
                line = self._random_lookup_line()
            if line is not None:
                self.lookup_offer = (line, self.lookup_ident)
                self.lookup_ident = (self.lookup_ident + 1) & 0xFF
        dut.s_lookup_valid.value = int(self.lookup_offer is not None)
        if self.lookup_offer is not None:
            dut.s_lookup_line.value = self.lookup_offer[0]
            dut.s_lookup_id.value = self.lookup_offer[1]

        # Host side of the recall path
        dut.m_recall_ready.value = int(not self.link_up or rng.random() < self.recall_ready_rate)
        self.ack_now = None
        if self.extra_acks:
            self.ack_now = self.extra_acks.popleft()
        elif self.link_up:
            due = [ack for ack in self.acks if ack[0] <= self.cycle and self._ack_allowed(ack[1])]
            if due:
                ack = min(due)
                self.acks.remove(ack)
                self.ack_now = ack[1]
        dut.s_recall_ack_valid.value = int(self.ack_now is not None)
        dut.s_recall_ack_tag.value = self.ack_now or 0
        dut.s_flush_done_valid.value = self.flush_pulse

        # Maintenance drain
        dut.s_drain_valid.value = int(self.drain_offer is not None)
        if self.drain_offer is not None:
            dut.s_drain_first.value = self.drain_offer[0]
            dut.s_drain_limit.value = self.drain_offer[1]

        if first_cycle:
            self.first_cycle_offers = dict(lookup=self.lookup_offer is not None,
                                           hop=self.handler.offering is not None,
                                           drain=self.drain_offer is not None)
            if any(self.first_cycle_offers.values()):
                filter_cover.event("access_first_cycle_after_reset")

    def _ack_allowed(self, tag):
        if not self.hold_acks:
            return True
        recall = self.model.recalls.get(tag)
        return self.ack_allow is not None and recall is not None and self.ack_allow(recall)

    def _drive_idle_inputs(self):
        dut = self.dut
        dut.s_lookup_valid.value = 0
        dut.s_hop_valid.value = 0
        dut.s_recall_blocked.value = 0
        dut.tx_dat_taken.value = 0
        dut.tx_rsp_taken.value = 0
        dut.tx_dat_sent.value = 0
        dut.tx_rsp_sent.value = 0
        dut.m_recall_ready.value = 0
        dut.s_recall_ack_valid.value = 0
        dut.s_flush_done_valid.value = 0
        dut.s_drain_valid.value = 0

    def _random_lookup_line(self):
        rng = self.rng
        if self.cycle % 16 == 0:
            self.held_cache = self.model.held_lines()
        if self.held_cache and rng.random() < self.held_share:
            return rng.choice(self.held_cache)
        if self.lookup_pool:
            return rng.choice(self.lookup_pool)
        return rng.getrandbits(20)

    def _reset_state(self):
        self.model.reset(self.cycle)
        self.handler.reset()
        self.lookup_offer = None
        self.lookup_queue.clear()
        self.lookups_open.clear()
        self.lookups_pending.clear()
        for fifo in self.link_fifos:
            fifo.clear()
        self.acks.clear()
        self.extra_acks.clear()
        self.recall_offer = None
        self.flush_pulse = 0
        self.drain_offer = None
        self.wakes_due.clear()
        self.counts = dict.fromkeys(PULSES, 0)
        self.link_up = 0
        self.reset_seen = 0

    def _link_down(self):
        self.handler.link_down()
        for fifo in self.link_fifos:
            for _, answer in fifo:
                answer.orphan = True
            fifo.clear()
        self.acks.clear()
        self.model.link_down()
        self.recall_offer = None

    def _sample(self):
        dut = self.dut
        model = self.model
        cycle = self.cycle

        if self.reset_cycles:
            # the first cycle with rst_n low still shows the state from before the edge
            self.reset_seen += 1
            if self.reset_seen > 1:
                for name in READY_VALID_OUTPUTS:
                    if int(getattr(dut, name).value) and name not in self.reset_faults:
                        # recorded and reported at the end, so the checks after reset still run
                        self.reset_faults[name] = cycle
                        self.dut._log.error(f"cycle {cycle}: {name} high in reset")
            self.reset_cycles -= 1
            return
        if not self.started:
            return

        progress = False
        first_cycle = self.first_cycle
        self.first_cycle = False

        # Host operation taken
        if int(dut.s_hop_valid.value) and int(dut.s_hop_ready.value):
            tracker = self.handler.offering
            self.handler.offering = None
            tracker.state = "wait"
            operation = model.hop_accepted(tracker.index, tracker.request.line, tracker.request.write, cycle)
            self._note_distance(operation)
            progress = True
            if first_cycle:
                self.first_cycle_accesses += 1

        # Lookup taken
        if int(dut.s_lookup_valid.value) and int(dut.s_lookup_ready.value):
            line, ident = self.lookup_offer
            self.lookup_offer = None
            self.lookups_open.append(Lookup(ident, line, cycle, model.hops_accepted))
            self._note_lookup_distance(line, cycle)
            progress = True
            if first_cycle:
                self.first_cycle_accesses += 1

        # Wakes, which replay only what parked in an earlier cycle
        if int(dut.m_wake_valid.value):
            set_index = int(dut.m_wake_set.value)
            self.wakes += 1
            if self.handler.wake(set_index):
                filter_cover.event("wake_replay")
            self.wakes_due = [due for due in self.wakes_due if due[1] != set_index]
            progress = True
        late = [due for due in self.wakes_due if due[0] < cycle]
        if late:
            raise FilterError(f"no m_wake of set {late[0][1]} within {WAKE_LIMIT} cycles of the RecallAck that "
                              f"freed its way, while host operations were parked on it")

        # Results, in operation order
        if int(dut.m_hop_valid.value):
            tracker = int(dut.m_hop_tracker.value)
            result = int(dut.m_hop_result.value)
            operation = model.hop_result(tracker, result, cycle)
            filter_cover.hop(operation.write, RESULT_NAMES[result])
            self.handler.result(tracker, result, cycle, self.rng)
            progress = True

        # Victim or drain picks
        if int(dut.m_snap_valid.value):
            tag = int(dut.m_snap_recall.value)
            region = int(dut.m_snap_region.value)
            model.snap(tag, region, cycle)
            if self.handler.snap(tag, region):
                filter_cover.event("recall_blocked")
            progress = True

        # Recall offered and taken
        self._sample_recall(cycle)

        # RecallAck and DeviceFlushDone driven this cycle
        if self.ack_now is not None:
            set_index = model.recall_ack(self.ack_now, cycle)
            self.handler.marked.pop(self.ack_now, None)
            parked = set_index is not None and any(tracker.state == "parked" and tracker.parked_set == set_index
                                                   for tracker in self.handler.trackers)
            if parked:
                self.wakes_due.append((cycle + WAKE_LIMIT, set_index))
            if self.reset_after_ack:
                self.reset_after_ack = False
                self.reset(1)
            progress = True
        if self.flush_pulse:
            model.flush_done(cycle)
            self.flush_pulse = 0

        # Lookup answers
        if int(dut.m_lookup_valid.value):
            ident = int(dut.m_lookup_id.value)
            held = int(dut.m_lookup_host_held.value)
            if not self.lookups_open:
                raise FilterError(f"m_lookup answer id {ident} with no lookup outstanding")
            lookup = self.lookups_open.popleft()
            if ident != lookup.ident:
                raise FilterError(f"m_lookup id {ident}, expected {lookup.ident} (answers come in request order)")
            latency = cycle - lookup.accepted
            if latency > LOOKUP_LATENCY:
                raise FilterError(f"lookup id {ident} of line {lookup.line:#x} answered {latency} cycles after it "
                                  f"was taken, the limit is {LOOKUP_LATENCY}")
            lookup.answer = held
            lookup.answered = cycle
            filter_cover.lookup(latency, bool(held))
            self.lookups_pending.append(lookup)
            progress = True
        if self.lookups_open and cycle - self.lookups_open[0].accepted > LOOKUP_LATENCY:
            lookup = self.lookups_open[0]
            raise FilterError(f"lookup id {lookup.ident} of line {lookup.line:#x} taken at cycle {lookup.accepted} "
                              f"has no answer after {LOOKUP_LATENCY} cycles")
        self._check_lookups()

        # Drain
        if int(dut.s_drain_valid.value) and int(dut.s_drain_ready.value):
            model.drain_start(*self.drain_offer, cycle)
            self.drain_offer = None
            progress = True
            if first_cycle:
                self.first_cycle_accesses += 1
        if int(dut.m_drain_done.value):
            model.drain_done()
            self.drains_done += 1
            filter_cover.event("drain_done")
            progress = True

        # Pulses
        for name in PULSES:
            if int(getattr(dut, name).value):
                self.counts[name] += 1
        if int(dut.stat_victim_wait.value):
            filter_cover.event("victim_queue")

        trusted = int(dut.filter_trusted.value)
        if model.trusted_cycle is not None and cycle > model.trusted_cycle + CLEAR_SLACK and not trusted:
            raise FilterError("filter_trusted low after DeviceFlushDone and the set clear")
        if model.trusted_cycle is None and trusted:
            raise FilterError("filter_trusted high before DeviceFlushDone")

        model.settle(cycle)
        for name in model.events:
            filter_cover.event(name)
        model.events.clear()
        for hook in self.cycle_hooks:
            hook(self)

        # Watchdog
        waiting = self.handler.busy() or self.lookups_open or (model.recalls and not self.hold_acks)
        if progress or not waiting or self.hold_acks:
            self.idle_cycles = 0
        else:
            self.idle_cycles += 1
            if self.idle_cycles > self.watchdog:
                states = {}
                for tracker in self.handler.trackers:
                    states[tracker.state] = states.get(tracker.state, 0) + 1
                raise FilterError(f"watchdog: no progress for {self.watchdog} cycles (trackers {states}, "
                                  f"{len(model.recalls)} recalls busy)")

    def _sample_recall(self, cycle):
        dut = self.dut
        model = self.model
        valid = int(dut.m_recall_valid.value)
        if not valid:
            if self.recall_offer is not None and self.link_up and cycle > 0:
                raise FilterError("m_recall_valid fell before its Recall was taken")
            self.recall_offer = None
            return
        header = int(dut.m_recall_header.value)
        if self.recall_offer is not None and self.recall_offer != header and self.link_up:
            raise FilterError("m_recall_header changed while the Recall waited for ready")
        if self.recall_offer is None and self.link_up:
            recall = model.check_recall_header(header)
            self._check_answers_sent(recall, cycle)
        self.recall_offer = header
        if not int(dut.m_recall_ready.value):
            return
        self.recall_offer = None
        if not self.link_up:
            return
        recall = model.check_recall_header(header)
        if recall.delivered:
            raise FilterError(f"Recall of region {recall.region:#x} (tag {recall.tag}) sent twice without a link "
                              f"down between")
        if recall.lost:
            recall.lost = False
            filter_cover.event("link_down_resend")
        recall.delivered = True
        recall.deliveries += 1
        recall.offered = cycle
        self.acks.append([cycle + self.rng.randint(*self.ack_delay), recall.tag])

    def _check_answers_sent(self, recall, cycle):
        """Every answer to an operation granted in the region before the recall must have left in a flit."""
        for answer in self.handler.by_region.get(recall.region, []):
            if answer.orphan or answer.granted > recall.snap_cycle:
                continue
            if answer.taken < 0:
                raise FilterError(f"Recall of region {recall.region:#x} offered while handler tracker "
                                  f"{answer.tracker}, granted at cycle {answer.granted}, still holds its answer "
                                  f"(s_recall_blocked bit {recall.tag} is high)")
            if answer.sent < 0 or answer.sent > cycle:
                raise FilterError(f"Recall of region {recall.region:#x} offered before the answer of tracker "
                                  f"{answer.tracker} (taken at cycle {answer.taken}) was sent in a flit")
            if answer.sent >= recall.snap_cycle:
                filter_cover.event("recall_waits_for_sent")
        self.handler.by_region.pop(recall.region, None)

    def _check_lookups(self):
        model = self.model
        while self.lookups_pending and self.lookups_pending[0].hops_before <= model.hops_resolved:
            lookup = self.lookups_pending.popleft()
            expected = model.held_at(lookup.line, lookup.accepted)
            self.lookups_checked += 1
            self.lookup_results.append((lookup.line, lookup.accepted, lookup.answer))
            if model.trusted_cycle is None or lookup.accepted <= model.trusted_cycle:
                filter_cover.event("untrusted_lookup")
            if expected is None or expected == bool(lookup.answer):
                continue
            if expected:
                raise FilterError(f"lookup of line {lookup.line:#x} taken at cycle {lookup.accepted} answered not "
                                  f"held, but the line was granted to the host and not freed by a RecallAck"
                                  f"{'' if model.trusted_cycle is not None and lookup.accepted > model.trusted_cycle else ' (filter untrusted)'}")
            freed = model.freed_within(lookup.line, lookup.accepted, LATE_CLEAR_CYCLES)
            if freed is not None:
                # a late clear is recorded and reported at the end, so the checks behind it still run
                self.late_clears += 1
                if self.late_clear is None:
                    self.late_clear = (f"lookup of line {lookup.line:#x} taken at cycle {lookup.accepted} answered "
                                       f"host-held {lookup.accepted - freed} cycles after the RecallAck that freed it")
                    self.dut._log.error(self.late_clear)
                continue
            raise FilterError(f"lookup of line {lookup.line:#x} taken at cycle {lookup.accepted} answered host-held, "
                              f"but no entry holds it")

    def _note_distance(self, operation):
        region = region_of(operation.line)
        set_index = self.model.set_of_region(region)
        for accepted, other_set in self.hop_accepts[-4:]:
            if other_set == set_index:
                filter_cover.distance("hop", operation.accepted - accepted)
        self.hop_accepts.append((operation.accepted, set_index))
        self.recent_hops.append((operation.accepted, operation.line, operation.write))
        del self.hop_accepts[:-8]

    def _note_lookup_distance(self, line, cycle):
        for accepted, other, write in self.recent_hops:
            if other == line and not write and cycle - accepted <= 6:
                filter_cover.distance("lookup", cycle - accepted)
                filter_cover.event("lookup_behind_insert")


def random_traffic(env, count, regions, write_share=0.2, lines_per_region=8):
    rng = env.rng
    for _ in range(count):
        region = rng.choice(regions)
        env.request(env.region_line(region, rng.randrange(lines_per_region)), rng.random() < write_share)
