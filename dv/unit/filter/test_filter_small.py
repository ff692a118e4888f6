"""Remote filter tests at 64 entries, so recalls never stop."""

import cocotb

import filter_scenarios as scenarios
from filter_env import FilterEnv

ENTRIES = 64


async def started(dut, trusted=True):
    env = FilterEnv(dut, ENTRIES)
    await env.start(trusted)
    return env


@cocotb.test(timeout_time=600, timeout_unit="us")
async def random_traffic_small(dut):
    """Random inserts, MemWrites and lookups over all eight sets, with drains."""
    env = await started(dut)
    await scenarios.random_mixed(env, rounds=40, sets=8, regions_per_set=12, lookup_rate=0.8, drain_every=5)
    env.finish("random_traffic_small")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def bypass_at_every_distance_small(dut):
    env = await started(dut)
    for distance in (1, 2, 3, 4):
        await scenarios.bypass_at_distance(env, distance, 2 * (distance - 1))
    env.finish("bypass_at_every_distance_small")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def full_set_recall_under_way_small(dut):
    env = await started(dut)
    await scenarios.full_set_recall_under_way(env, 3)
    env.finish("full_set_recall_under_way_small")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def lookups_around_recall_ack_small(dut):
    """Lookups of a recalled region in every cycle around its RecallAck."""
    env = await started(dut)
    env.held_share = 0.0
    await scenarios.lookups_around_recall_ack(env, 5)
    env.finish("lookups_around_recall_ack_small")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reset_in_traffic_small(dut):
    env = await started(dut)
    await scenarios.reset_in_traffic(env, sets=8)
    env.finish("reset_in_traffic_small")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def link_down_resends_recalls_small(dut):
    env = await started(dut)
    await scenarios.link_down_resend(env, sets=8)
    env.finish("link_down_resends_recalls_small")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def drain_under_inserts_small(dut):
    """A drain ends after one walk while host reads keep inserting regions of its range."""
    env = await started(dut)
    await scenarios.drain_under_inserts(env)
    env.finish("drain_under_inserts_small")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def drain_under_hop_stream_small(dut):
    """Host reads to the walked set in every cycle hold no drain past its bound."""
    env = await started(dut)
    await scenarios.drain_under_hop_stream(env, span=16)
    env.finish("drain_under_hop_stream_small")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def lookups_through_walk_hold_small(dut):
    """A lookup in every cycle through a bypassed drain step and its repeat, with an insert held back by the
    hold: lookups lose only the cycles of the inserts and the steps."""
    env = await started(dut)
    await scenarios.lookups_through_walk_hold(env)
    env.finish("lookups_through_walk_hold_small")
