"""Link port tests: traffic, back-pressure, credits and reset."""

import os

import cocotb

import link_cover
from link_env import (FEATURE_IDLE, FEATURE_INIT, FEATURE_SEQUENCED, LANE_FROM, MODE_PREDICATE, MODE_RATE, PEER,
                      LinkEnv, TestbenchError, check_buffer_fill, random_traffic)
from link_model import BUFFER_ENTRIES, CHANNELS as CHANNEL_NAMES, DAT, QUIET, REPLAY_TIMEOUT, REQ, RSP, SNP, WRT, Flit

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SCALE = int(os.environ.get("RK_TEST_SCALE", "1"))


async def settle_and_check(env, name):
    await env.drain()
    env.assert_credits_balanced()
    env.assert_statistics()
    link_cover.export(name)
    env.dut._log.info(env.summary())


async def count_until_blocked(env, sender, channel, quiet=300):
    """Send on one channel towards a stalled receiver; return the slots that crossed the link."""
    lane = env.lanes["ab" if sender == "a" else "ba"]
    before = lane.monitor.consumed[channel]
    still = 0
    last = before
    while still < quiet:
        await env.cycles(1)
        now = lane.monitor.consumed[channel]
        still = still + 1 if now == last else 0
        last = now
    return last - before


@cocotb.test(timeout_time=400, timeout_unit="us")
async def random_traffic_backpressure(dut):
    """Random packets on all five channels both ways, random gaps and back-pressure."""
    env = LinkEnv(dut, SEED)
    await env.start(delay_ab=7, delay_ba=19)
    env.set_rx_ready(0.6)
    env.set_tx_gap(0.3)
    random_traffic(env, 1500 * SCALE)
    await env.drain()
    env.set_rx_ready(0.25)
    random_traffic(env, 800 * SCALE, sizes=[1, 8])
    await settle_and_check(env, "random_traffic_backpressure")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def data_beat_gaps(dut):
    """Sources that pause between the beats of a data packet.

    Empty slots may then sit inside the packet, but only in a packet whose
    source paused, and no slot of another packet may.
    """
    env = LinkEnv(dut, SEED + 5)
    await env.start(delay_ab=2, delay_ba=5)
    env.set_rx_ready(0.8)
    env.set_tx_gap(0.2, beat_gap=0.5)
    random_traffic(env, 200 * SCALE, channels=[WRT, DAT], sizes=[5, 6, 7, 8])
    await env.drain()
    if any(lane.monitor.gaps_after_pause for lane in env.lanes.values()):
        link_cover.event("empty_slot_after_pause")
    await settle_and_check(env, "data_beat_gaps")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def credits_balance_at_quiescence(dut):
    """After traffic, a stalled receiver takes exactly its buffer's worth on every channel, both ways."""
    env = LinkEnv(dut, SEED + 1)
    await env.start(delay_ab=24, delay_ba=3)
    env.set_rx_ready(0.5)
    random_traffic(env, 300 * SCALE)
    await env.drain()
    env.assert_credits_balanced()
    env.set_rx_ready(1.0)
    await check_buffer_fill(env, "a", range(5))
    await env.drain()
    await check_buffer_fill(env, "b", range(5))
    await settle_and_check(env, "credits_balance_at_quiescence")


async def full_channel_while_others_progress(dut, seed, full, others, name):
    """Fill `full` at a receiver that never drains; the `others` must keep flowing."""
    env = LinkEnv(dut, seed)
    await env.start(delay_ab=12, delay_ba=12)
    receiver = env.sides["b"]
    receiver.rx[full].stalled = True
    slots = 0
    fits = None
    while slots < BUFFER_ENTRIES[full] + 64:
        packet = env.send_random("a", full)
        if fits is None and slots + packet.link_slots > BUFFER_ENTRIES[full]:
            fits = slots
        slots += packet.link_slots
    crossed = await count_until_blocked(env, "a", full)
    if crossed != fits:
        raise TestbenchError(f"{crossed} {CHANNEL_NAMES[full]} slots crossed towards a stalled receiver, "
                             f"expected the {fits} of the whole packets that fit {BUFFER_ENTRIES[full]} entries")
    link_cover.event("credits_exhausted")

    # other channels must still get through while the full one waits
    delivered = [env.boards["a"][channel].delivered for channel in others]
    for _ in range(150):
        for channel in others:
            if channel in (WRT, DAT):
                env.send_random("a", channel, sectors=env.rng.randint(1, 8))
            else:
                env.send_random("a", channel)
    senders = env.sides["a"].tx
    await env.wait_for(lambda: all(not senders[channel].queue and env.boards["a"][channel].outstanding() == 0
                                   for channel in others),
                       6000, f"{', '.join(CHANNEL_NAMES[c] for c in others)} delivery while "
                             f"{CHANNEL_NAMES[full]} is full")
    after = [env.boards["a"][channel].delivered for channel in others]
    if any(a - b != 150 for a, b in zip(after, delivered)):
        raise TestbenchError(f"other channels delivered {after} from {delivered}")
    if env.boards["a"][full].delivered != 0:
        raise TestbenchError(f"a {CHANNEL_NAMES[full]} packet was delivered to a stalled receiver")
    link_cover.event("other_channel_progress")

    receiver.rx[full].stalled = False
    await settle_and_check(env, name)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_req_while_snp_progresses(dut):
    """REQ credits run out at a receiver that never drains; SNP, RSP and DAT keep flowing."""
    await full_channel_while_others_progress(dut, SEED + 2, REQ, (SNP, RSP, DAT), "full_req_while_snp_progresses")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_wrt_while_dat_progresses(dut):
    """WRT credits run out at a receiver that never drains; answer data on DAT keeps flowing.

    A write that waits for a resource must never hold back the answer data that
    resource waits for, so WriteSectors and MemWrite travel apart from DAT.
    """
    await full_channel_while_others_progress(dut, SEED + 6, WRT, (DAT, RSP), "full_wrt_while_dat_progresses")


async def reset_in_traffic(dut, seed, victim):
    env = LinkEnv(dut, seed)
    await env.start(delay_ab=9, delay_ba=15)
    survivor = env.sides["b" if victim == "a" else "a"]
    target = env.sides[victim]
    env.set_rx_ready(0.7)
    env.set_tx_gap(0.2)
    random_traffic(env, 400)
    await env.cycles(150)

    # reset in mid-traffic, with packets offered on every channel in the first cycle after it
    pulses_survivor = survivor.link_down_pulses
    pulses_target = target.link_down_pulses
    env.reset(victim, 12)
    await env.cycles(6)
    for channel in range(5):
        if not target.tx[channel].queue:
            env.send_random(victim, channel)
    await env.wait_for(lambda: target.reset_cycles == 0, 50, "end of reset")
    await env.wait_for(lambda: survivor.link_down_pulses > pulses_survivor, 400,
                       "link_down pulse at the surviving port")
    await env.wait_for(lambda: target.link_down_pulses > pulses_target, 400,
                       f"link_down pulse at port {victim} after its reset")
    await env.wait_up()
    env.close_lossy_window()

    # after bring-up everything must get through again
    random_traffic(env, 300)
    await env.drain()
    offered = target.offered_first_cycle
    if not offered:
        raise TestbenchError(f"port {victim}: no packet was offered in the first cycle after reset")
    if not all(id(packet) in target.dropped for packet in offered):
        raise TestbenchError(f"port {victim}: a packet offered in the first cycle after reset was not taken and "
                             f"dropped while the link was down")
    for name in ("a", "b"):
        for board in env.boards[name]:
            board.drop_lossy()
    env.assert_credits_balanced()
    link_cover.export(f"reset_{victim}_in_traffic")
    dut._log.info(env.summary())


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_a_in_traffic(dut):
    """Port A reset under traffic: link down, retrain, link_down pulses, drop while down."""
    await reset_in_traffic(dut, SEED + 3, "a")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_b_in_traffic(dut):
    """Port B reset under traffic, the same from the other side."""
    await reset_in_traffic(dut, SEED + 4, "b")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_held_past_replay_timeout(dut):
    """Port B held in reset past two replay timeouts while A runs, then full delivery both ways."""
    env = LinkEnv(dut, SEED + 6)
    await env.start(delay_ab=5, delay_ba=11)
    random_traffic(env, 100)
    await env.cycles(60)

    # A waits for an INIT much longer than RK_REPLAY_TIMEOUT, with nothing arriving
    env.reset("b", 2 * REPLAY_TIMEOUT + 100)
    await env.wait_for(lambda: env.sides["b"].reset_cycles == 0, 2 * REPLAY_TIMEOUT + 150, "end of reset")
    await env.wait_up()
    env.close_lossy_window()
    for name in ("a", "b"):
        for board in env.boards[name]:
            board.drop_lossy()

    # flit counts restart at bring-up on one side only, so the statistics check of settle_and_check does not apply
    random_traffic(env, 300)
    await env.drain()
    env.assert_credits_balanced()
    link_cover.export("reset_held_past_replay_timeout")
    dut._log.info(env.summary())


def keep_queues_filled(env):
    """Cycle hook: a packet or two waits on every channel of both ports."""
    for name in ("a", "b"):
        for channel in range(5):
            if len(env.sides[name].tx[channel].queue) < 2:
                env.send_random(name, channel)


async def recover_and_drain(env, packets=40):
    """After resets: bring-up, then everything sent from then on must arrive."""
    await env.wait_for(lambda: not any(side.reset_cycles for side in env.sides.values()), 100, "end of reset")
    await env.wait_up()
    env.close_lossy_window()
    random_traffic(env, packets)
    await env.drain()
    for name in ("a", "b"):
        for board in env.boards[name]:
            board.drop_lossy()
    env.assert_credits_balanced()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def one_cycle_reset_in_traffic(dut):
    """Either port held in reset for exactly one rising edge while the link is up and busy.

    The specification gives no shortest reset, so link_down must follow a
    single reset cycle as it follows a long one.
    """
    env = LinkEnv(dut, SEED + 8)
    await env.start(delay_ab=4, delay_ba=9)
    env.set_rx_ready(0.8)
    for victim in ("a", "b", "b", "a", "a", "b"):
        side = env.sides[victim]
        env.cycle_hooks.append(keep_queues_filled)
        await env.cycles(env.rng.randint(20, 80))
        pulses = side.link_down_pulses
        env.reset(victim, 1)
        await env.wait_for(lambda: side.link_down_pulses > pulses, 20, f"link_down at port {victim}")
        env.cycle_hooks.remove(keep_queues_filled)
        await recover_and_drain(env)
    link_cover.export("one_cycle_reset_in_traffic")
    dut._log.info(env.summary())


async def set_delays(env, delay_ab, delay_ba):
    """Hold both ports in reset until the lanes are empty, change the delays and bring the link up."""
    env.reset("a", 40)
    env.reset("b", 40)
    await env.cycles(30)
    for lane, delay in (("ab", delay_ab), ("ba", delay_ba)):
        env.lanes[lane].delay = delay
        env.write(env.lanes[lane].controls["delay"], delay)
    await recover_and_drain(env, packets=10)


async def two_resets(env, first, second, gap):
    """Reset `first`, then `second` `gap` cycles later, each for 1 to 8 cycles, with packets always waiting.

    Both ports must then restart from sequence 0 together, so every packet
    sent after bring-up arrives once and in order.
    """
    env.cycle_hooks.append(keep_queues_filled)
    await env.cycles(env.rng.randint(30, 60))
    env.reset(first, env.rng.randint(1, 8))
    await env.cycles(gap)
    env.reset(second, env.rng.randint(1, 8))
    await env.wait_for(lambda: not any(side.reset_cycles for side in env.sides.values()), 100, "end of reset")
    await env.wait_up()
    env.cycle_hooks.remove(keep_queues_filled)
    await recover_and_drain(env)


async def two_resets_at_delays(dut, seed, first, second, gaps, name):
    env = LinkEnv(dut, seed)
    await env.start(delay_ab=2, delay_ba=2)
    for delay in range(2, 13):
        await set_delays(env, delay, env.rng.randint(2, 12))
        for _ in range(2):
            await two_resets(env, first, second, env.rng.randint(*gaps))
    link_cover.export(name)
    dut._log.info(env.summary())


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_both_in_traffic(dut):
    """Both ports reset in the same cycle, for 1 to 8 cycles each, at delays of 2 to 12 each way.

    Both then see INITs in INIT_SEEN and come up on an INIT with packets
    waiting, so a credit load in the first up cycle would meet the packer's
    first take.
    """
    await two_resets_at_delays(dut, SEED + 12, "a", "b", (0, 0), "reset_both_in_traffic")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_a_then_b(dut):
    """A reset, then B 16 to 30 cycles later, at delays of 2 to 12 each way.

    B comes out of reset while A's INITs and first sequenced flits of the
    session A started are still on the lane, and must not come up on them.
    """
    await two_resets_at_delays(dut, SEED + 9, "a", "b", (16, 30), "reset_a_then_b")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_b_then_a(dut):
    """B reset, then A 0 to 60 cycles later, at delays of 2 to 12 each way."""
    await two_resets_at_delays(dut, SEED + 10, "b", "a", (0, 60), "reset_b_then_a")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_again_in_quiet_time(dut):
    """A reset twice, the second time 10 to 60 cycles after the first, at delays of 2 to 12 each way."""
    await two_resets_at_delays(dut, SEED + 11, "a", "a", (10, 60), "reset_again_in_quiet_time")


class LateFlitWatch:
    """Cycle hook: count good non-INIT flits that reach a reset port after its quiet time and before any INIT.

    Until an INIT arrives, every such flit was sent in the session from
    before the reset, and the port must ignore it.
    """

    def __init__(self, env, name):
        self.side = env.sides[name]
        self.lane = env.lanes[LANE_FROM[PEER[name]]]
        self.since_reset = None
        self.late = 0

    def __call__(self, env):
        if self.side.reset_cycles:
            self.since_reset = -1
            return
        if self.since_reset is None:
            return
        self.since_reset += 1

        # Two cycles of margin each way around the end of the quiet time, so
        # no flit of the quiet time is counted and no INIT taken is missed.
        if self.since_reset < QUIET - 2 or not int(self.lane.rx_valid.value) or int(self.lane.rx_corrupted.value):
            return
        if Flit.decode(int(self.lane.rx_flit.value)).init:
            self.since_reset = None
        elif self.since_reset >= QUIET + 2:
            self.late += 1


INIT_ERRORS = (16, 40)


async def reset_sweep(dut, seed, delay_ab, delay_ba, name):
    """Reset one port, then the other 0 to 149 cycles later, with the first port's early INITs corrupted.

    The number of corrupted INITs alternates from gap to gap and swaps in
    the next pass, so two passes (scale 2) give every gap both counts.
    """
    env = LinkEnv(dut, seed)
    await env.start(delay_ab=2, delay_ba=2)
    await set_delays(env, delay_ab, delay_ba)
    late = {count: 0 for count in INIT_ERRORS}
    for first in ("a", "b"):
        watch = LateFlitWatch(env, first)
        env.cycle_hooks.append(watch)
        for sweep in range(SCALE):
            for gap in range(150):
                count = INIT_ERRORS[(gap + sweep) % 2]
                env.cycle_hooks.append(keep_queues_filled)
                await env.cycles(60 + gap % 7)
                env.inject(LANE_FROM[first], MODE_PREDICATE, count=count, predicate=FEATURE_INIT)
                before = watch.late
                env.reset(first, 1 + gap % 3)
                await env.cycles(gap)
                env.reset(PEER[first], 1 + (gap // 3) % 2)
                await env.cycles(100)
                env.cycle_hooks.remove(keep_queues_filled)
                for lane in ("ab", "ba"):
                    env.inject_off(lane)
                await recover_and_drain(env)
                late[count] += watch.late - before
        env.cycle_hooks.remove(watch)

    # With 40 INITs lost the peer answers after the quiet time, so its last
    # flits of the earlier session must have reached the reset port late.
    if not late[INIT_ERRORS[-1]]:
        raise TestbenchError(f"no flit of the earlier session arrived after the quiet time with "
                             f"{INIT_ERRORS[-1]} INITs corrupted")
    link_cover.event("flit_after_quiet_time")
    link_cover.export(name)
    dut._log.info(f"{env.summary()}; late flits by corrupted INITs {late}")


@cocotb.test(timeout_time=600 * SCALE, timeout_unit="us")
async def reset_sweep_delays_24_24(dut):
    """A reset, then B 0 to 149 cycles later, and the other way round, at delays of 24 both ways."""
    await reset_sweep(dut, SEED + 13, 24, 24, "reset_sweep_delays_24_24")


@cocotb.test(timeout_time=600 * SCALE, timeout_unit="us")
async def reset_sweep_delays_24_0(dut):
    """The same sweep at a delay of 24 from A to B and none back."""
    await reset_sweep(dut, SEED + 14, 24, 0, "reset_sweep_delays_24_0")


@cocotb.test(timeout_time=600 * SCALE, timeout_unit="us")
async def reset_sweep_delays_0_24(dut):
    """The same sweep at no delay from A to B and 24 back."""
    await reset_sweep(dut, SEED + 15, 0, 24, "reset_sweep_delays_0_24")


async def stress_round(env, rng):
    """One to four resets of either port under traffic, with random lengths, spacings, stalls and CRC errors."""
    events = []
    for _ in range(rng.choice((1, 2, 2, 3, 4))):
        events.append((rng.choice("ab"), rng.choice((1, 1, 2, 3, 8, 20)),
                       rng.choice((0, 1, 5, 20, 40, 50, 60, 64, 70, 90, 130))))
    stall = rng.random() < 0.3
    errors = rng.choice(("none", "none", "rate", "init", "all"))
    env.dut._log.info(f"resets {events}, stalled receivers {stall}, errors {errors}, "
                      f"delays {env.lanes['ab'].delay}/{env.lanes['ba'].delay}")

    env.cycle_hooks.append(keep_queues_filled)
    if stall:
        env.set_rx_ready(0.05)
    await env.cycles(rng.randint(20, 200))
    for name, length, gap in events:
        lane = rng.choice(("ab", "ba"))
        if errors == "rate":
            env.inject(lane, MODE_RATE, count=rng.randint(1, 6), rate=3000)
        elif errors == "init":
            env.inject(lane, MODE_PREDICATE, count=rng.randint(1, 30), predicate=FEATURE_INIT)
        elif errors == "all":
            env.inject(lane, MODE_PREDICATE, count=rng.randint(1, 30),
                       predicate=FEATURE_INIT | FEATURE_SEQUENCED | FEATURE_IDLE)
        env.reset(name, length)
        await env.cycles(max(gap, 1))
    await env.cycles(rng.randint(0, 100))

    env.cycle_hooks.remove(keep_queues_filled)
    for lane in ("ab", "ba"):
        env.inject_off(lane)
    env.set_rx_ready(1.0)
    await recover_and_drain(env)


async def reset_stress(dut, seed, delays, name):
    env = LinkEnv(dut, seed)
    await env.start(delay_ab=2, delay_ba=2)
    for index in range(60 * SCALE):
        if index % 5 == 0:
            await set_delays(env, *delays(env.rng))
        await stress_round(env, env.rng)
    link_cover.export(name)
    dut._log.info(env.summary())


@cocotb.test(timeout_time=400 * SCALE, timeout_unit="us")
async def reset_stress_largest_delays(dut):
    """Random reset rounds at delays of 24 both ways."""
    await reset_stress(dut, SEED + 16, lambda rng: (24, 24), "reset_stress_largest_delays")


@cocotb.test(timeout_time=400 * SCALE, timeout_unit="us")
async def reset_stress_random_delays(dut):
    """Random reset rounds at delays of 0 to 24 each way, new every five rounds."""
    await reset_stress(dut, SEED + 17, lambda rng: (rng.randint(0, 24), rng.randint(0, 24)),
                       "reset_stress_random_delays")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def partial_write_byte_enable(dut):
    """Writes with a byte-enable slot: none to eight sectors after it, both ways.

    A write with no strobe bit set travels as PARTIAL with MASK zero and the
    byte-enable slot alone. The lane monitor checks that the byte-enable slot
    directly follows the header and the sectors follow in order.
    """
    env = LinkEnv(dut, SEED + 7)
    await env.start(delay_ab=3, delay_ba=17)
    env.set_rx_ready(0.7)
    env.set_tx_gap(0.2)
    for name in ("a", "b"):
        for sectors in (0, 8, 1, 0, 0, 8, 8, 2):
            env.send_random(name, WRT, sectors=sectors, partial=True)
        for _ in range(150 * SCALE):
            sectors = env.rng.choice((0, 1, 2, 3, 5, 7, 8))
            env.send_random(name, WRT, sectors=sectors, partial=sectors == 0 or env.rng.random() < 0.7)
            if env.rng.random() < 0.3:
                env.send_random(name, env.rng.choice((REQ, RSP, DAT)))
    await env.drain()
    link_cover.event("partial_without_sectors")
    await settle_and_check(env, "partial_write_byte_enable")
