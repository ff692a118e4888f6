"""Stimulus shared by the remote filter test groups."""

from collections import deque

import filter_cover
from filter_env import TestbenchError, random_traffic
from filter_model import GRANTED, PARKED, UNCOVERED, WAYS


async def wait_requests(env, requests, limit=20000, what="every request answered"):
    await env.wait_for(lambda: all(request.done for request in requests), limit, what)


async def fill_set(env, set_index, count=WAYS, start=0, spacing=0):
    regions = env.set_regions(set_index, count, start)
    requests = []
    for region in regions:
        requests.append(env.request(env.region_line(region, env.rng.randrange(8))))
        if spacing:
            await env.cycles(spacing)
    await wait_requests(env, requests)
    for request in requests:
        if request.results[-1] != GRANTED:
            raise TestbenchError(f"insert of line {request.line:#x} into a set with a free way: {request.results}")
    return regions


def assert_results(request, expected, what):
    if request.results != expected:
        raise TestbenchError(f"{what}: results {request.results}, expected {expected}")


async def random_mixed(env, rounds, sets, regions_per_set, batch=40, write_share=0.2, lookup_rate=0.5,
                       drain_every=0):
    """Inserts, MemWrites, lookups and recalls over a few crowded sets, with an occasional drain."""
    model = env.model
    chosen = sorted(env.rng.sample(range(model.sets), sets))
    regions = [s + k * model.sets for s in chosen for k in range(regions_per_set)]
    env.lookup_pool = [env.region_line(region, line) for region in regions for line in range(8)]
    env.lookup_rate = lookup_rate
    for round_index in range(rounds):
        limit = None
        if drain_every and round_index % drain_every == drain_every - 1 and model.drain is None:
            first = env.rng.choice(regions)
            limit = first + model.sets * env.rng.randint(1, 3)
            env.drain(first, limit)
        allowed = [region for region in regions if limit is None or not first <= region < limit]
        random_traffic(env, batch, allowed, write_share)
        await env.wait_for(lambda: len(env.handler.requests) < batch // 2, 20000, "requests dispatched")
        if limit is not None:
            await env.wait_for(lambda: model.drain is None and env.drain_offer is None, 40000, "drain done")
    await env.settle()


async def bypass_at_distance(env, distance, set_index):
    """Eight inserts of one set `distance` cycles apart, each looked up right behind it, then a victim."""
    regions = env.set_regions(set_index, WAYS + 1)
    requests = []
    for region in regions[:WAYS]:
        line = env.region_line(region, env.rng.randrange(8))
        requests.append(env.request(line))
        await env.cycles(1)
        env.lookup(line)
        if distance > 1:
            await env.cycles(distance - 1)
    await wait_requests(env, requests)
    for request in requests:
        assert_results(request, [GRANTED], f"insert {request.line:#x} at distance {distance}")

    # Two lines of one new region, the second `distance` cycles behind the first
    pair_set = (set_index + 1) % env.model.sets
    pair_region = env.set_regions(pair_set, 1)[0]
    first = env.request(env.region_line(pair_region, 2))
    await env.cycles(distance)
    second = env.request(env.region_line(pair_region, 5))
    env.lookup(first.line)
    env.lookup(second.line)
    await wait_requests(env, [first, second])
    assert_results(first, [GRANTED], "first line of the pair")
    assert_results(second, [GRANTED], "second line of the pair")

    # The ninth region needs a victim, and the recall of the pair must name both lines
    victim = env.request(env.region_line(regions[WAYS], 0))
    await wait_requests(env, [victim])
    assert_results(victim, [PARKED, GRANTED], "ninth region of a full set")
    env.drain(pair_region, pair_region + 1)
    await env.settle()


async def bypass_case_distance_two(env, set_index):
    """The case file: lookups one and two cycles behind an insertion both answer host-held."""
    region = env.set_regions(set_index, 1)[0]
    line = env.region_line(region, 3)
    before = len(env.lookup_results)
    request = env.request(line)
    await env.cycles(1)
    env.lookup(line)
    await env.cycles(1)
    env.lookup(line)
    await wait_requests(env, [request])
    await env.wait_for(lambda: len(env.lookup_results) >= before + 2, 100, "both lookups answered")
    answers = [held for checked, _, held in env.lookup_results[before:] if checked == line]
    if answers != [1, 1]:
        raise TestbenchError(f"lookups one and two cycles behind the insertion answered {answers}, both must be "
                             f"host-held")


async def victim_queue_case(env):
    """The case file: a drain holds every recall tracker, a full set queues for a victim and is served."""
    model = env.model
    sets = model.sets
    queued_set = 35 % sets
    for set_index in range(min(40, sets)):
        await fill_set(env, set_index)
    env.hold_acks = True
    env.drain(0, 32)
    await env.wait_for(lambda: len(model.recalls) == 32 and all(r.delivered for r in model.recalls.values()),
                       20000, "32 recalls sent for the drain")
    before = env.counts["stat_victim_wait"]
    new_region = env.set_regions(queued_set, 1, WAYS)[0]
    parked = [env.request(env.region_line(new_region, 0)), env.request(env.region_line(new_region, 1))]
    await env.wait_for(lambda: all(request.results for request in parked), 2000, "both MemReads parked")
    for request in parked:
        if request.results[0] != PARKED:
            raise TestbenchError(f"MemRead of a full set with no recall tracker free: {request.results}")
    await env.cycles(20)
    if env.counts["stat_victim_wait"] == before:
        raise TestbenchError("stat_victim_wait did not pulse for a full set with every recall tracker busy")
    if any(model.set_of_region(recall.region) == queued_set for recall in model.recalls.values()):
        raise TestbenchError("a recall started in the queued set while every tracker was busy")

    # One drain recall completes: its tracker must take the queued set
    env.ack_allow = lambda recall: recall.region == 0 or model.set_of_region(recall.region) == queued_set
    await wait_requests(env, parked, 20000, "both parked MemReads served after one tracker freed")
    for request in parked:
        if request.results[-1] != GRANTED:
            raise TestbenchError(f"parked MemRead ended with {request.results}")
    env.ack_allow = None
    env.release_acks()
    await env.settle(60000)


async def victim_queue_all_busy(env, queued_sets=8):
    """32 victim recalls held, then more full sets than trackers: every set queues and is served."""
    model = env.model
    total = 32 + queued_sets
    for set_index in range(total):
        await fill_set(env, set_index)
    env.hold_acks = True
    first = [env.request(env.region_line(env.set_regions(s, 1, WAYS)[0], 1)) for s in range(32)]
    await env.wait_for(lambda: len(model.recalls) == 32, 5000, "32 victim recalls started")
    before = env.counts["stat_victim_wait"]
    queued = [env.request(env.region_line(env.set_regions(s, 1, WAYS)[0], 2)) for s in range(32, total)]
    await env.wait_for(lambda: all(request.results for request in queued), 5000, "queued MemReads parked")
    await env.cycles(20)
    if env.counts["stat_victim_wait"] - before < queued_sets:
        raise TestbenchError(f"stat_victim_wait pulsed {env.counts['stat_victim_wait'] - before} times for "
                             f"{queued_sets} sets that found every tracker busy")
    env.release_acks()
    await wait_requests(env, first + queued, 40000, "every parked MemRead served")
    for request in first + queued:
        if request.results[-1] != GRANTED:
            raise TestbenchError(f"MemRead {request.line:#x} ended with {request.results}")
    await env.settle()


async def full_set_recall_under_way(env, set_index):
    """A full set whose victim is still recalling: new regions park, and replay after the wake."""
    model = env.model
    await fill_set(env, set_index)
    env.hold_acks = True
    newcomers = [env.request(env.region_line(region, 4)) for region in env.set_regions(set_index, 3, WAYS)]
    await env.wait_for(lambda: all(request.results for request in newcomers), 1000, "the new regions' results")
    for request in newcomers:
        assert_results(request, [PARKED], "insert into a full set")
    await env.wait_for(lambda: len(model.recalls) >= 1, 1000, "a victim recall in the full set")
    await env.cycles(100)
    for request in newcomers:
        assert_results(request, [PARKED], "insert into a full set while its recall waits for RecallAck")
    env.release_acks()
    await wait_requests(env, newcomers)
    for request in newcomers:
        if request.results[-1] != GRANTED or PARKED not in request.results:
            raise TestbenchError(f"insert {request.line:#x} after the set's recall completed: {request.results}")
    await env.settle()


async def lookups_around_recall_ack(env, set_index, rounds=4):
    """A lookup of a recalled line in every cycle while its RecallAck arrives: not held from the next cycle on."""
    model = env.model
    await fill_set(env, set_index)
    for round_index in range(rounds):
        env.hold_acks = True
        newcomer = env.request(env.region_line(env.set_regions(set_index, 1, WAYS + round_index)[0], 0))
        await env.wait_for(lambda: model.recalls and all(r.delivered for r in model.recalls.values()), 2000,
                           "the victim Recall sent")
        recall = next(iter(model.recalls.values()))
        env.lookup_pool = [(recall.region << 3) | bit for bit in range(8) if (recall.mask >> bit) & 1]
        env.held_cache = []
        env.lookup_rate = 1.0
        await env.cycles(10)
        env.release_acks()
        await wait_requests(env, [newcomer])
        await env.cycles(20)
        env.lookup_rate = 0.0
    await env.settle()


async def untrusted_start(env):
    model = env.model
    regions = env.set_regions(7, 4)
    absent = [env.region_line(region + 40, 6) for region in regions]
    for line in absent:
        env.lookup(line)
    writes = [env.request(line, write=True) for line in absent[:2]]
    reads = [env.request(env.region_line(region, 1)) for region in regions]
    await wait_requests(env, writes + reads)
    for request in writes:
        assert_results(request, [GRANTED], "MemWrite while untrusted")
    for line in absent:
        env.lookup(line)
    await env.cycles(40)
    if env.dut.filter_trusted.value:
        raise TestbenchError("filter_trusted high before DeviceFlushDone")

    env.flush_done()
    await env.cycles(3)
    for line in absent:
        env.lookup(line)
    for region in regions:
        env.lookup(env.region_line(region, 1))
        env.lookup(env.region_line(region, 2))
    uncovered = env.request(absent[0], write=True)
    covered = env.request(env.region_line(regions[0], 1), write=True)
    await wait_requests(env, [uncovered, covered])
    assert_results(uncovered, [UNCOVERED], "MemWrite to an uncovered line once trusted")
    assert_results(covered, [GRANTED], "MemWrite to a covered line")
    if not env.dut.filter_trusted.value:
        raise TestbenchError("filter_trusted low after DeviceFlushDone")
    await env.settle()
    if model.trusted_cycle is None:
        raise TestbenchError("DeviceFlushDone was not seen")


async def flush_done_at_once(env):
    """DeviceFlushDone right after bring-up: lookups answer host-held until the set clear ends, then from the
    entries."""
    env.lookup_pool = [env.region_line(region, 0) for region in range(0x9000, 0x9040)]
    env.flush_done()
    env.lookup_rate = 1.0
    await env.cycles(env.model.sets + 200)
    request = env.request(env.region_line(0x9100, 1))
    await wait_requests(env, [request])
    assert_results(request, [GRANTED], "insert after DeviceFlushDone")
    await env.settle()


async def lookup_stream(env, count):
    """A lookup offered in every cycle while host requests take the pipeline now and then."""
    regions = env.set_regions(3, 12) + env.set_regions(4, 12)
    env.lookup_pool = [env.region_line(region, line) for region in regions for line in range(8)]
    env.lookup_rate = 1.0
    random_traffic(env, count, regions, 0.2)
    await env.settle()


async def reset_in_traffic(env, sets=4, reset_cycles=6):
    model = env.model
    regions = [s + k * model.sets for s in range(sets) for k in range(10)]
    env.lookup_pool = [env.region_line(region, line) for region in regions for line in range(8)]
    env.lookup_rate = 0.5
    random_traffic(env, 120, regions)
    await env.cycles(300)
    env.reset(reset_cycles)
    await env.cycles(min(3, reset_cycles))

    # Offered in the first cycle after reset: a lookup, a host operation and a drain
    probe = env.region_line(regions[0], 0)
    env.lookup(probe)
    request = env.request(env.region_line(regions[1], 3))
    env.drain(regions[2], regions[2] + 1)
    before = len(env.lookup_results)
    await env.wait_for(lambda: not env.in_reset and env.first_cycle_offers, 100, "the first cycle after reset")
    if not all(env.first_cycle_offers.values()):
        raise TestbenchError(f"not every access was offered in the first cycle after reset: {env.first_cycle_offers}")
    await wait_requests(env, [request], 2000)
    assert_results(request, [GRANTED], "insert offered in the first cycle after reset")
    await env.wait_for(lambda: len(env.lookup_results) > before, 200, "the first lookup after reset answered")
    if env.lookup_results[before] != (probe, env.lookup_results[before][1], 1):
        raise TestbenchError(f"first lookup after reset answered {env.lookup_results[before]}, the untrusted "
                             f"filter must answer host-held")
    await env.wait_for(lambda: model.drain is None and env.drain_offer is None, 20000, "the first drain done")
    env.lookup_rate = 0.0
    await env.cycles(60)
    env.flush_done()
    env.lookup_rate = 0.5
    random_traffic(env, 120, regions)
    await env.settle()


async def reset_around_recall_ack(env, set_index=2):
    """One-edge resets on the edge after a RecallAck, while its tracker is done, and on a stray RecallAck."""
    model = env.model
    await fill_set(env, set_index)
    env.hold_acks = True
    env.request(env.region_line(env.set_regions(set_index, 1, WAYS)[0], 0))
    await env.wait_for(lambda: model.recalls and all(recall.delivered for recall in model.recalls.values()), 5000,
                       "the victim Recall sent")
    env.reset_after_ack = True
    env.release_acks()
    await env.wait_for(lambda: env.in_reset, 2000, "the reset after the RecallAck")
    await env.wait_for(lambda: not env.in_reset, 100, "the end of the reset after the RecallAck")
    await env.cycles(40)

    # A RecallAck for no recall, offered in the reset cycle
    env.ack_in_reset = 5
    env.reset(1)
    await env.wait_for(lambda: env.in_reset, 100, "the reset with a stray RecallAck")
    await env.wait_for(lambda: not env.in_reset, 100, "the end of the reset with a stray RecallAck")
    await env.cycles(40)
    await env.settle()


async def duplicate_recall_ack(env, set_index):
    model = env.model
    await fill_set(env, set_index)
    held = model.held_lines()
    env.recall_ack(5)
    await env.cycles(10)
    victim = env.request(env.region_line(env.set_regions(set_index, 1, WAYS)[0], 0))
    await wait_requests(env, [victim])
    await env.settle()
    done = [tag for tag in range(32) if tag not in model.recalls]
    env.recall_ack(done[0])
    env.recall_ack(done[1])
    await env.cycles(10)
    for line in held + model.held_lines():
        env.lookup(line)
    await env.settle()
    if model.duplicate_acks != 3:
        raise TestbenchError(f"{model.duplicate_acks} duplicate RecallAcks seen by the model, 3 sent")
    if len(model.regions) != WAYS:
        raise TestbenchError(f"{len(model.regions)} entries after the duplicates, expected {WAYS}")


async def link_down_resend(env, sets=6):
    model = env.model
    for set_index in range(sets):
        await fill_set(env, set_index)
    env.hold_acks = True
    victims = [env.request(env.region_line(env.set_regions(s, 1, WAYS)[0], 0)) for s in range(sets)]
    await env.wait_for(lambda: len(model.recalls) == sets and all(r.delivered for r in model.recalls.values()),
                       5000, "every victim Recall sent")
    env.bounce_link(40)
    await env.wait_for(lambda: env.link_up, 200, "link up again")
    await env.wait_for(lambda: all(r.delivered for r in model.recalls.values()), 5000,
                       "every outstanding Recall sent again")
    env.release_acks()
    await wait_requests(env, victims)
    await env.settle()


async def drain_with_traffic(env):
    model = env.model
    sets = model.sets
    for set_index in range(8):
        await fill_set(env, set_index, WAYS - 2)
    env.lookup_pool = [env.region_line(s + k * sets, 0) for s in range(8) for k in range(WAYS)]
    env.lookup_rate = 0.4
    env.drain(0, 3 * sets)
    outside = [s + k * sets for s in range(8, 16) for k in range(4)]
    random_traffic(env, 80, outside)
    await env.wait_for(lambda: model.drain is None and env.drain_offer is None, 60000, "drain done")
    left = [region for region in model.regions if region < 3 * sets]
    if left:
        raise TestbenchError(f"regions {left[:4]} of the drained range still have entries")
    await env.settle()



async def grant_around_drain_pick(env, set_index, offsets=range(-2, 14)):
    """A drain of one valid region and an insert of a new line of that region, offered at a swept offset
    from the drain. An insert decided before the pick is GRANTED and its line is in the Recall's mask; one
    decided after it PARKS and is granted in a new entry after the wake."""
    model = env.model
    outcomes = []
    for step, offset in enumerate(offsets):
        region = env.set_regions(set_index, 1, step)[0]
        first = env.request(env.region_line(region, 0))
        await wait_requests(env, [first])
        await env.cycles(20)
        line = env.region_line(region, 1 + step % 7)
        if offset < 0:
            request = env.request(line)
            await env.cycles(-offset)
            env.drain(region, region + 1)
        else:
            env.drain(region, region + 1)
            await env.cycles(offset)
            request = env.request(line)
        await wait_requests(env, [request])
        await env.wait_for(lambda: model.drain is None, 4000, "the drain's end")
        outcomes.append(request.results[0])
        if request.results[-1] != GRANTED:
            raise TestbenchError(f"insert {line:#x} at offset {offset} from a drain pick: {request.results}")
        await env.settle()
    if GRANTED not in outcomes or PARKED not in outcomes:
        raise TestbenchError(f"the sweep did not span the pick: first results {outcomes}")
    return outcomes


async def drain_under_inserts(env, busy_sets=16):
    """A drain must end after one walk and its recalls while host reads keep inserting regions of its range,
    and within the specification's length."""
    model = env.model
    sets = model.sets
    busy_sets = min(busy_sets, sets)
    clock = DrainClock(env)
    for set_index in range(busy_sets):
        await fill_set(env, set_index, 4)
    regions = [s + k * sets for s in range(busy_sets) for k in range(6)]
    env.drain(0, 4 * sets)
    start = env.cycle

    # One walk at about four cycles a set, with margin, and a recall latency for every range entry of the
    # busy sets plus the wait at the end
    limit = 8 * sets + 300 * (4 * busy_sets + 1)
    while env.drain_offer is not None or model.drain is not None:
        if env.cycle - start > limit:
            raise TestbenchError(f"drain of [0, {4 * sets:#x}) not done {limit} cycles after it was offered, "
                                 f"with host reads inserting regions of its range")
        random_traffic(env, 1, regions, write_share=0.1)
        await env.cycles(8)

    length = clock.done - clock.started
    bound = clock.bound(sets)
    env.dut._log.info(f"drain of [0, {4 * sets:#x}) under inserting reads took {length} cycles, bound {bound} "
                      f"(S {sets}, R {len(clock.latencies)}, L {max(clock.latencies, default=0)})")
    if length > bound:
        raise TestbenchError(f"drain of [0, {4 * sets:#x}) took {length} cycles with host reads inserting regions "
                             f"of its range, the specification's bound is {bound}")
    await env.settle()


async def lookups_behind_present_inserts(env, set_index, gaps=range(0, 7)):
    """Inserts of a line whose presence bit is already set write nothing back, so a lookup of the line may
    enter at any distance behind one, three cycles included; each must answer host-held."""
    region = env.set_regions(set_index, 1)[0]
    line = env.region_line(region, 2)
    first = env.request(line)
    await wait_requests(env, [first])
    for gap in gaps:
        request = env.request(line)
        await env.cycles(gap)
        env.lookup(line)
        await wait_requests(env, [request])
        assert_results(request, [GRANTED], f"insert of present line {line:#x}")
        await env.cycles(12)
    await env.settle()


# Drain length of the interface specification (Command ring): a fixed setup, 17 cycles for every set
# walked, and for every recall completed while the drain runs its latency and two steps, plus one more
# latency for the wait at the end
DRAIN_SETUP_CYCLES = 4
DRAIN_STEP_CYCLES = 17


class DrainClock:
    """Drain start and end, and every recall the filter released in between with its latency from the
    claim of its tracker."""

    def __init__(self, env):
        self.recalls = env.dut.u_filter.u_recalls
        self.started = None
        self.done = None
        self.claims = {}
        self.latencies = []
        env.cycle_hooks.append(self.sample)

    def sample(self, env):
        dut = env.dut
        cycle = env.cycle
        running = self.started is not None and self.done is None and cycle > self.started

        # Claims and releases at the recall table
        if int(self.recalls.release_valid.value):
            tracker = int(self.recalls.release_tracker.value)
            claimed = self.claims.pop(tracker, None)
            if running:
                if claimed is None:
                    raise TestbenchError(f"cycle {cycle}: recall tracker {tracker} released with no claim seen")
                self.latencies.append(cycle - claimed)
        if int(self.recalls.claim_valid.value):
            tracker = int(self.recalls.claim_tracker.value)
            if tracker in self.claims:
                raise TestbenchError(f"cycle {cycle}: recall tracker {tracker} claimed twice")
            self.claims[tracker] = cycle

        if int(dut.s_drain_valid.value) and int(dut.s_drain_ready.value):
            self.started = cycle
            self.done = None
            self.latencies = []
        if int(dut.m_drain_done.value) and running:
            self.done = cycle

    def bound(self, walked):
        longest = max(self.latencies, default=0)
        return (DRAIN_SETUP_CYCLES + DRAIN_STEP_CYCLES * walked
                + len(self.latencies) * (longest + 2 * DRAIN_STEP_CYCLES) + longest)


async def drain_under_hop_stream(env, span, in_range=2, outside=4, drains=3, hop_cycles=4000):
    """Drains of [0, span) while the handler offers a MemRead in every cycle to the set the walk is on.
    Each read is of a region outside the range, new lines first, so most of them write the set back while
    the walk reads it. Every drain must end within the specification's length."""
    model = env.model
    sets = model.sets
    walked = min(span, sets)
    walk = env.dut.u_filter.u_walk
    env.ack_delay = (4, 20)
    clock = DrainClock(env)
    lines = {}
    for set_index in range(walked):
        regions = env.set_regions(set_index, outside, in_range)
        lines[set_index] = [env.region_line(region, line) for line in range(8) for region in regions]

    for drain in range(drains):
        for set_index in range(walked):
            await fill_set(env, set_index, in_range)
        await env.settle()
        env.drain(0, span)
        await env.wait_for(lambda: clock.started is not None and env.drain_offer is None, 200, "drain taken")
        offered = 0
        while clock.done is None and offered < hop_cycles:
            if len(env.handler.requests) + len(env.handler.offers) < 2:
                set_index = int(walk.set_reg.value) % walked
                pool = lines[set_index]
                env.request(pool[offered % len(pool)])
            offered += 1
            await env.cycles(1)
        await env.wait_for(lambda: clock.done is not None, 20000, "the drain's end")
        length = clock.done - clock.started
        bound = clock.bound(walked)
        env.dut._log.info(f"drain {drain} of [0, {span:#x}) under full-rate host reads took {length} cycles, "
                          f"bound {bound} ({len(clock.latencies)} recalls, longest "
                          f"{max(clock.latencies, default=0)} cycles)")
        if length > bound:
            raise TestbenchError(f"drain {drain} of [0, {span:#x}) took {length} cycles with host reads to the "
                                 f"walked set in every cycle, the specification's bound is {bound}")
        clock.started = None
        await env.settle()


# Lookup cycles a host request takes by the interface specification (Filter lookup port): its own cycle,
# and the cycle before its write-back when it inserts a region or sets a presence bit
INSERT_LOOKUP_CYCLES = 2

# Cycles after the last result of a case before its refusals are totalled
LOOKUP_CYCLES_AFTER = 12


class LookupRefusals:
    """Cycles in which a lookup is offered and s_lookup_ready is low, counted while `counting` is set."""

    def __init__(self, env):
        self.pipe = env.dut.u_filter.u_pipe
        self.counting = False
        self.cycles = []
        self.in_hold = 0
        env.cycle_hooks.append(self.sample)

    def sample(self, env):
        dut = env.dut
        if not self.counting or not int(dut.s_lookup_valid.value):
            return
        if not int(dut.s_lookup_ready.value):
            self.cycles.append(env.cycle)
        elif int(self.pipe.walk_hold_reg.value) and int(dut.s_hop_valid.value):
            self.in_hold += 1
            filter_cover.event("lookup_in_walk_hold")


async def lookups_through_walk_hold(env, offsets=range(1, 12)):
    """A drain step that decides on a row bypassed from an insert, with a second insert offered at a swept
    offset and a lookup offered in every cycle. The drained region has no entry, so no recall starts, and
    the only operations are the two inserts, the step and its repeat. Lookups must lose no other cycle, so
    the hold before the repeat, which keeps the second insert back, must take lookups."""
    model = env.model
    sets = model.sets
    refusals = LookupRefusals(env)
    counts = {}
    env.lookup_pool = [env.region_line(region, line) for region in range(8 * sets) for line in (0, 5)]
    for step, offset in enumerate(offsets):
        walked = step % (sets // 2)
        other = walked + sets // 2
        drained = env.set_regions(walked, 1, WAYS + step)[0]
        first = env.request(env.region_line(env.set_regions(walked, 1, 1 + step // (sets // 2))[0], 5))
        env.drain(drained, drained + 1)
        env.lookup_rate = 1.0
        refusals.cycles = []
        refusals.counting = True
        await env.cycles(offset)
        second = env.request(env.region_line(env.set_regions(other, 1, 1 + step // (sets // 2))[0], 0))
        await wait_requests(env, [first, second], 400, "both inserts answered")
        await env.wait_for(lambda: model.drain is None and env.drain_offer is None, 400, "the drain's end")
        await env.cycles(LOOKUP_CYCLES_AFTER)
        refusals.counting = False
        assert_results(first, [GRANTED], f"insert ahead of the drain step (offset {offset})")
        assert_results(second, [GRANTED], f"insert at offset {offset} from the drain")

        # Two inserts, and a drain step with at most one repeat
        budget = 2 * INSERT_LOOKUP_CYCLES + 2
        counts[offset] = len(refusals.cycles)
        if len(refusals.cycles) > budget:
            raise TestbenchError(f"second insert at offset {offset}: lookups refused in cycles {refusals.cycles}, "
                                 f"{len(refusals.cycles)} in all, but two inserts and a drain step with its "
                                 f"repeat take at most {budget}")
        await env.settle()
    env.dut._log.info(f"lookup cycles refused by offset of the second insert: {counts}, "
                      f"{refusals.in_hold} lookups taken in a hold")
    if not refusals.in_hold:
        raise TestbenchError("no lookup was taken while a drain step's repeat held a host operation back, so "
                             "the sweep missed the hold")


# Lookup cycles a drain takes by the interface specification (Filter lookup port): one cycle in five while
# it runs, and one more for each recall it starts
DRAIN_LOOKUP_PERIOD = 5

# A recall's snapshot shows the cycle after its tracker is claimed, and the claim is the recall's start
SNAP_AFTER_START = 1


class DrainLookups:
    """Lookups offered and refused and recalls started from a drain's acceptance to its done, in windows
    that close `split` cycles after the acceptance and at the done."""

    def __init__(self, env, split=None):
        self.split = split
        self.taken = None
        self.done = None
        self.windows = []
        env.cycle_hooks.append(self.sample)

    def _open(self, cycle):
        self.start = cycle
        self.offered = 0
        self.refused = []
        self.snaps = []

    def _close(self, cycle):
        self.windows.append(dict(start=self.start, cycles=cycle - self.start, offered=self.offered,
                                 refused=self.refused, snaps=len(self.snaps), snap_cycles=self.snaps))
        self._open(cycle)

    def sample(self, env):
        dut = env.dut
        cycle = env.cycle
        if int(dut.s_drain_valid.value) and int(dut.s_drain_ready.value):
            self.taken = cycle
            self.done = None
            self.windows = []
            self._open(cycle)
        if self.taken is None or self.done is not None:
            return
        if self.split is not None and cycle == self.taken + self.split:
            self._close(cycle)
        if int(dut.s_lookup_valid.value):
            self.offered += 1
            if not int(dut.s_lookup_ready.value):
                self.refused.append(cycle)
        if int(dut.m_snap_valid.value):
            self.snaps.append(cycle)
        if int(dut.m_drain_done.value):
            self.done = cycle
            self._close(cycle + 1)


def drain_lookup_budget(window):
    """Refusals allowed from a window's start to its last refused cycle: one in five, one per recall."""
    if not window["refused"]:
        return 0
    span = window["refused"][-1] - window["start"] + 1
    return -(-span // DRAIN_LOOKUP_PERIOD) + window["snaps"]


def check_drain_window(window, what):
    if window["offered"] != window["cycles"]:
        raise TestbenchError(f"{what}: a lookup offered in {window['offered']} of {window['cycles']} cycles, "
                             f"expected every cycle")
    budget = drain_lookup_budget(window)
    refused = window["refused"]
    if len(refused) > budget:
        span = refused[-1] - window["start"] + 1
        raise TestbenchError(f"{what}: {len(refused)} lookups refused in the {span} cycles from cycle "
                             f"{window['start']} to the last refusal, with {window['snaps']} recalls started, "
                             f"but a drain takes one cycle in five and one for each recall it starts "
                             f"(at most {budget}); refused in cycles {refused[:24]}")

    # Every refusal not charged to a recall started by then comes a period or more after the previous such one
    starts = deque(window["snap_cycles"])
    unused = charged = 0
    previous = None
    for cycle in refused:
        while starts and starts[0] <= cycle + SNAP_AFTER_START:
            starts.popleft()
            unused += 1
        if previous is None or cycle - previous >= DRAIN_LOOKUP_PERIOD:
            previous = cycle
        elif unused:
            unused -= 1
            charged += 1
        else:
            near = [other for other in refused if cycle - 4 * DRAIN_LOOKUP_PERIOD <= other <= cycle]
            raise TestbenchError(f"{what}: lookup refused in cycle {cycle}, within {DRAIN_LOOKUP_PERIOD} cycles of "
                                 f"the refusal in cycle {previous}, with every recall started by then already "
                                 f"charged, but a drain takes one cycle in five and one for each recall it starts; "
                                 f"refused in cycles {near} and recalls started at snapshots "
                                 f"{window['snap_cycles'][:24]}")
    return charged


async def lookups_through_drain(env, base=0x2000, walked=64, spacing=4):
    """A lookup offered in every cycle through two drains of `walked` sets with no host operation running.
    The first drain's range holds no entry, so the drain alone takes lookup cycles until its done. The
    second range holds one entry in every `spacing`-th set, and the RecallAcks are held until the walk must
    have ended (a setup and 17 cycles a set), so up to then only the walk and its recall starts take them."""
    model = env.model
    sets = model.sets
    empty_range = base
    recall_range = base + sets
    outside = base + 2 * sets
    env.lookup_pool = [env.region_line(region + offset, line)
                       for region in (empty_range, recall_range, outside) for offset in range(walked)
                       for line in (0, 3)]
    env.held_share = 0.3

    # Entries of other regions in the walked sets, and entries of the second range in every fourth set
    for set_index in range(0, walked, 2):
        await fill_set(env, set_index, 1, start=outside // sets)
    in_range = [recall_range + set_index for set_index in range(0, walked, spacing)]
    requests = [env.request(env.region_line(region, 1 + index % 7)) for index, region in enumerate(in_range)]
    await wait_requests(env, requests)
    for request in requests:
        assert_results(request, [GRANTED], f"insert of line {request.line:#x}")
    await env.settle()

    # Drain of a range with no entry
    counter = DrainLookups(env)
    env.lookup_rate = 1.0
    env.drain(empty_range, empty_range + walked)
    await env.wait_for(lambda: counter.done is not None, 20 * walked + 400, "the first drain's done")
    await env.cycles(2)
    env.lookup_rate = 0.0
    whole = counter.windows[0]
    check_drain_window(whole, f"drain of {walked} sets with no entry in range")
    if whole["snaps"]:
        raise TestbenchError(f"the drain of a range with no entry started {whole['snaps']} recalls")
    env.dut._log.info(f"drain of {walked} sets with no entry in range: {len(whole['refused'])} lookups refused "
                      f"in {whole['cycles']} cycles (budget {drain_lookup_budget(whole)})")
    await env.settle()

    # Drain of a range with entries, RecallAcks held through the walk
    walk_cycles = DRAIN_SETUP_CYCLES + DRAIN_STEP_CYCLES * walked
    env.cycle_hooks.remove(counter.sample)
    counter = DrainLookups(env, split=walk_cycles)
    env.hold_acks = True
    env.lookup_rate = 1.0
    env.drain(recall_range, recall_range + walked)
    await env.wait_for(lambda: len(counter.windows) == 1, walk_cycles + 200, "the end of the walk's window")
    walk = counter.windows[0]
    if walk["snaps"] != len(in_range):
        raise TestbenchError(f"the drain started {walk['snaps']} recalls before any RecallAck, expected one for "
                             f"each of the {len(in_range)} entries of its range")
    charged = check_drain_window(walk, f"drain of {walked} sets recalling {len(in_range)} entries, RecallAcks held")
    filter_cover.event("lookups_through_drain")
    env.release_acks()
    await env.wait_for(lambda: counter.done is not None, 20000, "the second drain's done")
    await env.cycles(2)
    env.lookup_rate = 0.0
    acks = counter.windows[1]
    env.dut._log.info(f"drain recalling {len(in_range)} entries: {len(walk['refused'])} lookups refused in the "
                      f"first {walk['cycles']} cycles (budget {drain_lookup_budget(walk)}, {charged} of them within "
                      f"{DRAIN_LOOKUP_PERIOD} cycles of the one before and charged to recall starts), then "
                      f"{len(acks['refused'])} in {acks['cycles']} cycles while the RecallAcks came")
    left = [region for region in model.regions if recall_range <= region < recall_range + walked]
    if left:
        raise TestbenchError(f"regions {left[:4]} of the drained range still have entries")
    await env.settle()
