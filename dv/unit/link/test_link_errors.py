"""Link port tests: CRC errors, go-back-N replay and a full replay buffer."""

import os

import cocotb

import link_cover
from link_env import (FEATURE_ACK, FEATURE_CREDIT, FEATURE_REPLAY_REQ, FEATURE_SEQUENCED, FEATURE_THREE_PACKETS,
                      MODE_PREDICATE, MODE_RATE, LinkEnv, TestbenchError, check_buffer_fill, random_traffic)
from link_model import DAT, REPLAY_DEPTH, SNP, WRT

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
