"""Link port tests: CRC errors, go-back-N replay and a full replay buffer."""

import os

import cocotb

import link_cover
from link_env import (FEATURE_ACK, FEATURE_CREDIT, FEATURE_IDLE, FEATURE_INIT, FEATURE_REPLAY_REQ, FEATURE_SEQUENCED,
                      FEATURE_THREE_PACKETS, MODE_PREDICATE, MODE_RATE, MODE_SEQ, LinkEnv, TestbenchError,
                      check_buffer_fill, queue_answer_stream, random_traffic)
from link_model import (CHANNELS, DAT, QUIET, REPLAY_DEPTH, REPLAY_TIMEOUT, REQ, RESTART_RESENDS, RSP, SEQ_MODULO,
                        SNP, WRT, Flit, three_responses)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SCALE = int(os.environ.get("RK_TEST_SCALE", "1"))


async def finish(env, name):
    await env.drain()
    for lane in ("ab", "ba"):
        env.inject_off(lane)
    env.assert_credits_balanced()
    env.assert_statistics()
    for lane in env.lanes.values():
        if lane.corrupted_arrivals:
            link_cover.event(f"crc_error_{lane.name}")
    replays = {name: side.replays for name, side in env.sides.items()}
    env.dut._log.info(f"{env.summary()}; replays {replays}")
    link_cover.export(name)


async def wait_corrupted(env, lane, count, limit=4000):
    lane = env.lanes[lane]
    await env.wait_for(lambda: lane.corrupted_arrivals >= count, limit, f"{count} corrupted flits on lane {lane.name}")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def random_crc_errors(dut):
    """Single-bit errors on random flits in both directions under random traffic."""
    env = LinkEnv(dut, SEED)
    await env.start(delay_ab=5, delay_ba=11)
    env.set_rx_ready(0.7)
    env.set_tx_gap(0.2)
    env.inject("ab", MODE_RATE, count=30, rate=1500)
    env.inject("ba", MODE_RATE, count=30, rate=1500)
    random_traffic(env, 1200 * SCALE)
    await finish(env, "random_crc_errors")
    if any(side.replays == 0 for side in env.sides.values()):
        raise TestbenchError("no replay started after CRC errors in both directions")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def crc_error_three_packets(dut):
    """Errors on flits that carry data of three responses (a tail and two data headers)."""
    env = LinkEnv(dut, SEED + 1)
    await env.start(delay_ab=8, delay_ba=8)
    # one packet per cycle on each data channel builds a backlog of small packets at the packer
    for _ in range(400):
        env.send_random("a", DAT, sectors=env.rng.choice([1, 1, 2]))
        env.send_random("a", WRT, sectors=1, partial=env.rng.random() < 0.3)
    env.inject("ab", MODE_PREDICATE, count=4, predicate=FEATURE_THREE_PACKETS)
    await wait_corrupted(env, "ab", 4)
    if not env.lanes["ab"].corrupted_features & FEATURE_THREE_PACKETS:
        raise TestbenchError("no three-packet flit was corrupted")
    link_cover.event("crc_error_three_packets")
    await finish(env, "crc_error_three_packets")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def crc_error_credit_returns(dut):
    """Errors on flits carrying credit returns; the credits must still come back exactly once."""
    env = LinkEnv(dut, SEED + 2)
    await env.start(delay_ab=6, delay_ba=14)
    random_traffic(env, 800 * SCALE)
    env.inject("ba", MODE_PREDICATE, count=6, predicate=FEATURE_CREDIT)
    env.inject("ab", MODE_PREDICATE, count=6, predicate=FEATURE_CREDIT)
    await wait_corrupted(env, "ba", 6)
    await wait_corrupted(env, "ab", 6)
    link_cover.event("crc_error_credit_return")
    await env.drain()
    env.assert_credits_balanced()
    await check_buffer_fill(env, "a", range(5))
    await check_buffer_fill(env, "b", range(5))
    await finish(env, "crc_error_credit_returns")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def crc_error_ack_and_replay_request(dut):
    """Errors on flits carrying acknowledgements, then on the flit carrying a replay request."""
    env = LinkEnv(dut, SEED + 3)
    await env.start(delay_ab=10, delay_ba=4)
    random_traffic(env, 800 * SCALE)
    env.inject("ba", MODE_PREDICATE, count=5, predicate=FEATURE_ACK)
    await wait_corrupted(env, "ba", 5)
    link_cover.event("crc_error_ack")

    # an error towards B makes B ask for a replay; that request is lost too
    await env.cycles(50)
    corrupted = env.lanes["ba"].corrupted_arrivals
    env.inject("ba", MODE_PREDICATE, count=1, predicate=FEATURE_REPLAY_REQ)
    env.inject("ab", MODE_PREDICATE, count=1, predicate=FEATURE_SEQUENCED)
    await wait_corrupted(env, "ba", corrupted + 1)
    if not env.lanes["ba"].corrupted_features & FEATURE_REPLAY_REQ:
        raise TestbenchError("no flit with a replay request was corrupted")
    link_cover.event("crc_error_replay_request")
    await finish(env, "crc_error_ack_and_replay_request")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def crc_error_both_directions(dut):
    """Errors in both directions within one round trip, several times over."""
    env = LinkEnv(dut, SEED + 4)
    await env.start(delay_ab=16, delay_ba=16)
    env.set_rx_ready(0.8)
    random_traffic(env, 1000 * SCALE)
    for round_number in range(1, 5):
        await env.cycles(120)
        env.inject("ab", MODE_PREDICATE, count=1, predicate=FEATURE_SEQUENCED)
        env.inject("ba", MODE_PREDICATE, count=1, predicate=FEATURE_SEQUENCED)
        await wait_corrupted(env, "ab", round_number, limit=100)
        await wait_corrupted(env, "ba", round_number, limit=100)
    link_cover.event("crc_error_both_directions")
    await finish(env, "crc_error_both_directions")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def replay_buffer_full(dut):
    """With the replay request lost, the sender runs until its replay buffer is full, then replays."""
    env = LinkEnv(dut, SEED + 5)
    await env.start(delay_ab=24, delay_ba=24)
    env.watchdog = 3000
    for _ in range(700):
        channel = env.rng.choice(range(5))
        sectors = 8 if channel in (WRT, DAT) else None
        if channel == SNP and env.rng.random() < 0.5:
            channel = 0
        env.send_random("a", channel, sectors=sectors)
    await env.cycles(40)
    env.inject("ba", MODE_PREDICATE, count=1, predicate=FEATURE_REPLAY_REQ)
    env.inject("ab", MODE_PREDICATE, count=1, predicate=FEATURE_SEQUENCED)
    await wait_corrupted(env, "ba", 1, limit=400)
    monitor = env.lanes["ab"].monitor
    await env.wait_for(lambda: monitor.outstanding >= REPLAY_DEPTH, 600, "a full replay buffer")
    link_cover.event("replay_buffer_full")
    # the sender must hold while full; the monitor flags any new flit beyond the depth
    env.set_rx_ready(0.5)
    await finish(env, "replay_buffer_full")
    if monitor.max_outstanding != REPLAY_DEPTH:
        raise TestbenchError(f"{monitor.max_outstanding} flits unacknowledged at most, depth {REPLAY_DEPTH}")


# Counterexamples of the link replay model, replayed on the ports

def stall_channel(env, channel):
    for side in env.sides.values():
        side.rx[channel].stalled = True
        side.rx[channel].budget = 0


def free_entries(env, name, channel, count=1):
    """Let port `name` hand `count` packets of a stalled channel on, which returns their credits."""
    env.sides[name].rx[channel].budget += count


async def wait_new_flits(env, lane, count, limit=200):
    monitor = env.lanes[lane].monitor
    await env.wait_for(lambda: monitor.first_flits >= count, limit, f"{count} sequenced flits on lane {lane}")


async def wait_offered(env, name, channel, limit=200):
    valid = env.sides[name].rx[channel].valid
    await env.wait_for(lambda: int(valid.value), limit, f"port {name} offering a {CHANNELS[channel]} packet")


async def finish_case(env, name):
    for side in env.sides.values():
        for monitor in side.rx:
            monitor.stalled = False
    await finish(env, name)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def link_replay_errors_both_ways(dut):
    """Errors in both directions within one round trip (dv/tests/cases/link_replay_errors_both_ways.txt).

    A's credit-only flit 3 and B's credit-only flit 2 are corrupted, so each
    port's replay request reaches the other only in flits dropped for their
    sequence number. Both waits must end and every packet arrive once.
    """
    delay = 12
    env = LinkEnv(dut, SEED + 6)
    await env.start(delay_ab=delay, delay_ba=delay)
    stall_channel(env, REQ)
    ab, ba = env.lanes["ab"].monitor, env.lanes["ba"].monitor
    both_waiting = []
    env.cycle_hooks.append(lambda env: both_waiting.append(env.cycle) if ab.rx_waiting and ba.rx_waiting else None)

    # B's flit 0, A's credit-only flit 0
    env.send_random("b", REQ)
    await wait_offered(env, "a", REQ)
    free_entries(env, "a", REQ)
    await wait_new_flits(env, "ab", 1)
    await env.cycles(delay + 4)

    # A's flit 1 and B's flit 1, then A's flit 2
    env.send_random("a", REQ)
    env.send_random("b", REQ)
    await wait_new_flits(env, "ab", 2)
    await wait_new_flits(env, "ba", 2)
    env.send_random("a", REQ)
    await wait_new_flits(env, "ab", 3)
    await env.cycles(delay + 4)

    # A's credit-only flit 3 and B's credit-only flit 2 are lost. B frees its
    # two entries as the bad flit reaches it, so that its request rides first
    # in flit 3, which A drops for its sequence number.
    env.inject("ab", MODE_SEQ, count=1, predicate=FEATURE_SEQUENCED, seq=3)
    env.inject("ba", MODE_SEQ, count=1, predicate=FEATURE_SEQUENCED, seq=2)
    free_entries(env, "a", REQ)
    await wait_new_flits(env, "ab", 4)
    await env.cycles(delay - 2)
    free_entries(env, "b", REQ)
    await env.cycles(1)
    free_entries(env, "b", REQ)
    await wait_corrupted(env, "ab", 1, limit=100)
    await wait_corrupted(env, "ba", 1, limit=100)
    await env.wait_for(lambda: not ab.rx_waiting and not ba.rx_waiting, 2000, "the end of both error waits")
    if not both_waiting or not ba.requests_in_dropped:
        raise TestbenchError(f"case not reached: {len(both_waiting)} cycles with both ports waiting, "
                             f"{ba.requests_in_dropped} replay requests to A in flits it dropped")
    if not (ab.resends and ba.resends):
        raise TestbenchError(f"A resent {ab.resends} flits and B {ba.resends}, expected a replay on each side")
    link_cover.event("replay_request_in_dropped_flit")
    link_cover.event("crc_error_both_directions")
    await finish_case(env, "link_replay_errors_both_ways")
    if any(side.replays == 0 for side in env.sides.values()):
        raise TestbenchError("a port did not replay")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def link_replay_lost_request(dut):
    """The flit carrying a replay request is lost (dv/tests/cases/link_replay_lost_request.txt).

    A's credit-only flit 1 and then B's replay request are corrupted. B must
    repeat the request RK_REPLAY_TIMEOUT cycles later, and A's flits 1 and 2
    must then arrive once and in order.
    """
    delay = 10
    env = LinkEnv(dut, SEED + 7)
    await env.start(delay_ab=delay, delay_ba=delay)
    stall_channel(env, REQ)
    ba = env.lanes["ba"].monitor

    # B's flit 0 and A's flit 0
    env.send_random("b", REQ)
    env.send_random("a", REQ)
    await wait_offered(env, "a", REQ)
    await wait_offered(env, "b", REQ)

    # B's credit-only flit 1 arrives
    free_entries(env, "b", REQ)
    await wait_new_flits(env, "ba", 2)
    await env.cycles(delay + 4)

    # A's credit-only flit 1 is lost, then B's replay request
    env.inject("ab", MODE_SEQ, count=1, predicate=FEATURE_SEQUENCED, seq=1)
    env.inject("ba", MODE_PREDICATE, count=1, predicate=FEATURE_REPLAY_REQ)
    free_entries(env, "a", REQ)
    await env.wait_for(lambda: ba.replay_requests, 200, "B's replay request")
    lost_cycle, lost_seq = ba.replay_requests[0]
    if lost_seq != 1:
        raise TestbenchError(f"B asked for a replay from {lost_seq}, expected 1")

    # B's flit 2 ends A's wait; A's second packet (its flit 2) is dropped by B
    env.send_random("b", REQ)
    await wait_corrupted(env, "ba", 1, limit=100)
    await wait_new_flits(env, "ba", 3)
    await env.cycles(2 * delay + 8)
    env.send_random("a", REQ)
    free_entries(env, "a", REQ)

    # B repeats its request after the timeout
    await env.wait_for(lambda: len(ba.replay_requests) > 1, 600, "a repeated replay request from B")
    repeat_cycle, repeat_seq = ba.replay_requests[1]
    gap = repeat_cycle - lost_cycle
    if repeat_seq != 1 or not REPLAY_TIMEOUT - 8 <= gap <= REPLAY_TIMEOUT + 8:
        raise TestbenchError(f"B's next replay request names {repeat_seq} {gap} cycles after the lost one, "
                             f"expected 1 after {REPLAY_TIMEOUT}")
    if not env.lanes["ba"].corrupted_features & FEATURE_REPLAY_REQ:
        raise TestbenchError("the flit with B's replay request was not corrupted")
    dut._log.info(f"B repeated its replay request {gap} cycles after the lost one")
    await finish_case(env, "link_replay_lost_request")
    if env.lanes["ab"].monitor.resends < 2:
        raise TestbenchError(f"A resent {env.lanes['ab'].monitor.resends} flits, expected its flits 1 and 2")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def link_replay_ack_during_replay(dut):
    """An acknowledgement frees the entry a running replay is about to resend
    (dv/tests/cases/link_replay_ack_during_replay.txt).

    B's idle flit is corrupted while A sends a packet in every flit, so A's
    next flit carries a replay request that B receives after sending its own
    packet flit, and A's flit after that acknowledges it. B's resend must be
    dropped as a duplicate. The offset of B's packet is swept until the
    acknowledgement overtakes the replay.
    """
    delay = 8
    env = LinkEnv(dut, SEED + 8)
    await env.start(delay_ab=delay, delay_ba=delay)
    lane = env.lanes["ba"]
    ab, ba = env.lanes["ab"].monitor, lane.monitor
    reached = 0
    for offset in range(1, 11):
        requests = len(ab.replay_requests)
        corrupted = int(lane.corrupted_count.value)
        acknowledged = ba.resends_acknowledged

        # B's idle flit is lost; A keeps a packet in every flit around the error, and B sends one
        env.inject("ba", MODE_PREDICATE, count=1, predicate=FEATURE_IDLE)
        await env.wait_for(lambda: int(lane.corrupted_count.value) > corrupted, 100, "a corrupted idle flit from B")
        for _ in range(2 * delay + 16):
            env.send_random("a", env.rng.choice((REQ, RSP, SNP)))
        await env.cycles(offset)
        env.send_random("b", REQ)
        await env.drain()
        await env.wait_for(lambda: not ab.rx_waiting and not ba.rx_waiting, 600, "the end of the error wait")
        if len(ab.replay_requests) - requests > 1:
            raise TestbenchError(f"offset {offset}: A sent {len(ab.replay_requests) - requests} replay requests "
                                 f"for one bad flit")
        if ba.resends_acknowledged > acknowledged:
            reached += 1
            link_cover.event("ack_during_replay")
        dut._log.info(f"offset {offset}: A sent {len(ab.replay_requests) - requests} replay requests, "
                      f"B resent {ba.resends_acknowledged - acknowledged} acknowledged flits")
    if not reached:
        raise TestbenchError("case not reached: no resend of an acknowledged flit at any offset")
    await finish_case(env, "link_replay_ack_during_replay")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def crc_error_three_responses(dut):
    """Errors on flits that carry sectors of three DAT answers: the tail of one, a whole one and the head of a third."""
    env = LinkEnv(dut, SEED + 9)
    await env.start(delay_ab=12, delay_ba=12)
    lane = env.lanes["ab"]
    queue_answer_stream(env, "a", 40)
    env.inject("ab", MODE_PREDICATE, count=3, predicate=FEATURE_THREE_PACKETS)
    await env.wait_for(lambda: lane.corrupted_arrivals >= 3 or not env.outstanding(), 3000,
                       "three corrupted three-packet flits or the end of the stream")
    carried = [[(CHANNELS[c], slots) for c, _, slots in contents] for contents in lane.corrupted_contents]
    dut._log.info(f"corrupted flits carried {carried}")
    if lane.corrupted_arrivals < 3 or not all(three_responses(contents) for contents in lane.corrupted_contents):
        raise TestbenchError(f"{lane.corrupted_arrivals} flits corrupted, expected three with sectors of three "
                             f"answers; they carried {carried}")
    link_cover.event("crc_error_three_responses")
    link_cover.event("crc_error_three_packets")
    await finish(env, "crc_error_three_responses")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def ack_in_dropped_flits(dut):
    """Acknowledgements in flits the receiver drops for their sequence number free the replay buffer.

    A streams into a stalled RSP receiver, so its replay buffer holds a round
    trip of flits while B stays idle and holds none. Then B sends a REQ in
    every flit, and its flit 0 is lost together with the first resend of it,
    so A drops every flit of B until its replay request times out. Those
    flits acknowledge A's. A must go on sending a new flit every cycle; had
    it ignored the acknowledgements, its replay buffer would fill and stop it
    before the window ends.
    """
    delay = 24
    window = 230
    env = LinkEnv(dut, SEED + 10)
    await env.start(delay_ab=delay, delay_ba=delay)
    ab, ba = env.lanes["ab"], env.lanes["ba"]
    env.sides["b"].rx[RSP].stalled = True
    for _ in range(120):
        env.send_random("a", RSP)
    await env.cycles(3 * delay)
    if ba.monitor.first_flits:
        raise TestbenchError(f"B sent {ba.monitor.first_flits} sequenced flits before the case")

    # B's flit 0 and its first resend are lost
    env.inject("ba", MODE_SEQ, count=2, predicate=FEATURE_SEQUENCED, seq=0)
    for _ in range(window + 40):
        env.send_random("b", REQ)
    await wait_corrupted(env, "ba", 1, limit=100)
    if not env.sides["a"].tx[RSP].queue:
        raise TestbenchError("A's RSP stream ended before the case")
    for _ in range(window + 10):
        env.send_random("a", REQ)
    first = ab.monitor.first_flits
    acks = ba.acks_in_dropped

    # the longest stretch in which every flit from B was dropped for its number
    stretch = {"start": env.cycle, "outstanding": ab.monitor.outstanding, "idle": ba.idle_arrivals, "best": 0}

    def follow(env):
        if ba.idle_arrivals != stretch["idle"]:
            stretch.update(start=env.cycle, outstanding=ab.monitor.outstanding, idle=ba.idle_arrivals)
        stretch["best"] = max(stretch["best"], stretch["outstanding"] + env.cycle - stretch["start"])

    env.cycle_hooks.append(follow)
    await env.cycles(window)
    env.cycle_hooks.remove(follow)
    sent = ab.monitor.first_flits - first
    acks = ba.acks_in_dropped - acks
    # flits A would have held unacknowledged at the end of that stretch, had it ignored dropped flits
    unfreed = stretch["best"]
    dut._log.info(f"A: {sent} new flits in {window} cycles, {acks} acknowledgements taken from dropped flits, "
                  f"up to {unfreed} unacknowledged without them, {ba.corrupted_arrivals} flits of B lost")
    if not ba.monitor.rx_waiting or ba.corrupted_arrivals < 2 or unfreed <= REPLAY_DEPTH + 8:
        raise TestbenchError(f"case not reached: A waiting {ba.monitor.rx_waiting}, {ba.corrupted_arrivals} "
                             f"flits of B lost, {acks} acknowledgements in dropped flits, at most {unfreed} "
                             f"flits unacknowledged without them")
    link_cover.event("ack_in_dropped_flit")
    if sent < window - 8:
        raise TestbenchError(f"A sent {sent} new flits in {window} cycles with packets waiting, so it did not "
                             f"free entries acknowledged in flits it dropped")
    env.sides["b"].rx[RSP].stalled = False
    await finish(env, "ack_in_dropped_flits")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def replay_repeated_until_it_arrives(dut):
    """A lost resend: the replay request is repeated on its timeout, and only then.

    A's flit 6 and then its first resend are lost. B is already waiting when
    the bad resend arrives, so it asks again only after the timeout, and not
    a third time, because the second replay arrives.
    """
    env = LinkEnv(dut, SEED + 11)
    await env.start(delay_ab=10, delay_ba=10)
    ab, ba = env.lanes["ab"], env.lanes["ba"]
    env.inject("ab", MODE_SEQ, count=2, predicate=FEATURE_SEQUENCED, seq=6)
    for _ in range(40):
        env.send_random("a", env.rng.choice((REQ, RSP, DAT)))
    await wait_corrupted(env, "ab", 1, limit=200)
    await wait_corrupted(env, "ab", 2, limit=200)
    if not ab.monitor.resends:
        raise TestbenchError("the second corrupted flit was not a resend")
    link_cover.event("replay_resend_corrupted")
    await env.wait_for(lambda: len(ba.monitor.replay_requests) >= 2, REPLAY_TIMEOUT + 200,
                       "a repeated replay request from B")
    (first_cycle, first_seq), (repeat_cycle, repeat_seq) = ba.monitor.replay_requests[:2]
    gap = repeat_cycle - first_cycle
    if first_seq != 6 or repeat_seq != 6 or not REPLAY_TIMEOUT - 8 <= gap <= REPLAY_TIMEOUT + 8:
        raise TestbenchError(f"B asked for {first_seq}, then for {repeat_seq} {gap} cycles later, expected 6 "
                             f"twice, {REPLAY_TIMEOUT} cycles apart")
    link_cover.event("replay_request_repeated")
    await env.drain()
    await env.cycles(REPLAY_TIMEOUT + 50)
    if len(ba.monitor.replay_requests) != 2:
        raise TestbenchError(f"B sent {len(ba.monitor.replay_requests)} replay requests, expected 2: "
                             f"{ba.monitor.replay_requests}")
    if ba.monitor.rx_waiting:
        raise TestbenchError("B still waits after the second replay")
    await finish(env, "replay_repeated_until_it_arrives")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def second_request_restarts_replay(dut):
    """A second replay request that arrives during a replay restarts it.

    A's flit k and B's replay request are lost, so A fills its replay buffer
    before B repeats the request, and the replay that follows resends 192
    flits. The first resend of k + 4 is lost as well, so B asks again from
    k + 4 while A is early in that replay. A may send at most four more
    flits of that replay after the request arrives, must then go back to
    k + 4 and resend from there in order, and B must need no further request.
    """
    delay = 24
    skip = 4
    env = LinkEnv(dut, SEED + 12)
    await env.start(delay_ab=delay, delay_ba=delay)
    env.watchdog = 3000
    ab, ba = env.lanes["ab"], env.lanes["ba"]
    resends = []

    def follow(env):
        if env.cycle in ab.monitor.resend_cycles:
            resends.append((env.cycle, Flit.decode(int(ab.tx_flit.value)).seq))

    env.cycle_hooks.append(follow)
    for _ in range(700):
        channel = env.rng.choice(range(5))
        sectors = 8 if channel in (WRT, DAT) else None
        if channel == SNP and env.rng.random() < 0.5:
            channel = REQ
        env.send_random("a", channel, sectors=sectors)
    await env.cycles(40)

    # Flit k and the request for it are lost; A runs until its replay buffer is full
    env.inject("ba", MODE_PREDICATE, count=1, predicate=FEATURE_REPLAY_REQ)
    env.inject("ab", MODE_PREDICATE, count=1, predicate=FEATURE_SEQUENCED)
    await wait_corrupted(env, "ba", 1, limit=400)
    first = ba.monitor.replay_requests[0][1]
    restart = (first + skip) % SEQ_MODULO
    last = (first + REPLAY_DEPTH - 1) % SEQ_MODULO
    await env.wait_for(lambda: ab.monitor.outstanding >= REPLAY_DEPTH, 600, "a full replay buffer")

    # The first resend of k + 4 is lost too
    env.inject("ab", MODE_SEQ, count=1, predicate=FEATURE_SEQUENCED, seq=restart)
    await env.wait_for(lambda: len(ba.monitor.replay_requests) >= 2, REPLAY_TIMEOUT + 100,
                       "B's repeated replay request")
    await wait_corrupted(env, "ab", 2, limit=200)
    await env.wait_for(lambda: len(ba.monitor.replay_requests) >= 3, 200, "B's request for the lost resend")
    requests = ba.monitor.replay_requests
    if [seq for _, seq in requests[:3]] != [first, first, restart]:
        raise TestbenchError(f"B's replay requests {requests[:3]}, expected {first}, {first} and {restart}")
    arrival = requests[2][0] + delay
    await env.wait_for(lambda: any(cycle > arrival and seq == restart for cycle, seq in resends), 400,
                       f"A resending {restart} after the second request arrived")
    if ba.corrupted_arrivals != 1:
        raise TestbenchError(f"{ba.corrupted_arrivals} flits of B corrupted, so the second request was lost")

    # The first replay was under way when the request arrived, and A went back within four resends
    lost_resend = next(cycle for cycle, seq in resends if seq == restart)
    again = next(cycle for cycle, seq in resends if cycle > arrival and seq == restart)
    before = [seq for cycle, seq in resends if lost_resend < cycle <= arrival]
    between = [seq for cycle, seq in resends if arrival < cycle < again]
    if not before or before[-1] == last:
        raise TestbenchError(f"case not reached: the replay from {first} had ended when B's second request "
                             f"arrived at cycle {arrival}")
    if last in between:
        raise TestbenchError(f"A finished the replay from {first} (resent {last}) after B's request for "
                             f"{restart} arrived at cycle {arrival}, and only then went back")
    if len(between) > RESTART_RESENDS:
        raise TestbenchError(f"A sent {len(between)} more flits of the replay from {first} after B's request for "
                             f"{restart} arrived at cycle {arrival}, expected at most {RESTART_RESENDS}")
    expected = [(before[-1] + 1 + index) % SEQ_MODULO for index in range(len(between))]
    if between != expected:
        raise TestbenchError(f"resends between the second request and its restart: {between}, expected "
                             f"{expected}")
    link_cover.event("replay_restarted")
    dut._log.info(f"replay from {first}: request for {restart} arrived at A at cycle {arrival} while it resent "
                  f"{before[-1]}; {len(between)} more resends, then {restart} again at cycle {again}")

    # The restarted replay resends every flit from k + 4 in order
    await env.drain()
    after = [seq for cycle, seq in resends if cycle >= again]
    expected = [(restart + index) % SEQ_MODULO for index in range(REPLAY_DEPTH - skip)]
    if after[:len(expected)] != expected or len(after) != len(expected):
        raise TestbenchError(f"the restarted replay resent {len(after)} flits, {after[:8]} ... {after[-4:]}, "
                             f"expected {restart} to {last} in order")
    await env.cycles(REPLAY_TIMEOUT + 50)
    if len(ba.monitor.replay_requests) != 3 or ba.monitor.rx_waiting:
        raise TestbenchError(f"B sent {len(ba.monitor.replay_requests)} replay requests, expected 3, and is "
                             f"{'still' if ba.monitor.rx_waiting else 'no longer'} waiting")
    env.cycle_hooks.remove(follow)
    await finish(env, "second_request_restarts_replay")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def crc_errors_in_quiet_time(dut):
    """Flits corrupted on their way into A while A is quiet after its reset.

    A ignores every flit of its quiet time, so these count as no CRC error and
    start no error wait, and the link comes up as after a clean reset.
    """
    env = LinkEnv(dut, SEED + 13)
    await env.start(delay_ab=6, delay_ba=10)
    env.set_rx_ready(0.8)
    random_traffic(env, 300)
    await env.cycles(80)

    side = env.sides["a"]
    lane = env.lanes["ba"]
    errors = side.crc_errors
    arrived = lane.corrupted_arrivals
    env.reset("a", 3)
    await env.wait_for(lambda: side.released or not side.reset_cycles, 20, "end of reset")
    env.inject("ba", MODE_PREDICATE, count=20, predicate=FEATURE_INIT | FEATURE_SEQUENCED | FEATURE_IDLE)
    await env.cycles(QUIET - 2)
    corrupted = lane.corrupted_arrivals - arrived
    if corrupted < 20:
        raise TestbenchError(f"{corrupted} corrupted flits reached A in its quiet time, expected 20")
    if side.crc_errors != errors:
        raise TestbenchError(f"A counted {side.crc_errors - errors} CRC errors in its quiet time")
    if side.up:
        raise TestbenchError("A came up in its quiet time")
    env.inject_off("ba")

    await env.wait_up()
    env.close_lossy_window()
    random_traffic(env, 200)
    await env.drain()
    for name in ("a", "b"):
        for board in env.boards[name]:
            board.drop_lossy()
    env.assert_credits_balanced()
    if side.crc_errors != errors:
        raise TestbenchError(f"A counted {side.crc_errors - errors} CRC errors after its reset")
    link_cover.export("crc_errors_in_quiet_time")
    dut._log.info(env.summary())
