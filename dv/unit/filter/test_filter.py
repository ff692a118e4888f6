"""Remote filter tests at the shipped size of 8,192 entries."""

import cocotb

import filter_scenarios as scenarios
from filter_env import FilterEnv

ENTRIES = 8192


async def started(dut, trusted=True, flush_delay=None):
    env = FilterEnv(dut, ENTRIES)
    await env.start(trusted, flush_delay=flush_delay)
    return env


@cocotb.test(timeout_time=400, timeout_unit="us")
async def random_traffic(dut):
    """Inserts, MemWrites, lookups, victim recalls and drains over six crowded sets."""
    env = await started(dut)
    await scenarios.random_mixed(env, rounds=30, sets=6, regions_per_set=11, lookup_rate=0.8, drain_every=4)
    env.finish("random_traffic")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def bypass_at_every_distance(dut):
    """Host operations on one set 1, 2, 3 and 4 cycles apart, lookups right behind each insertion."""
    env = await started(dut)
    for distance in (1, 2, 3, 4):
        await scenarios.bypass_at_distance(env, distance, 16 * distance)
    env.finish("bypass_at_every_distance")


@cocotb.test(timeout_time=50, timeout_unit="us")
async def filter_bypass_at_distance_two(dut):
    """Lookups one and two cycles behind an insertion of their line both answer host-held."""
    env = await started(dut)
    for set_index in (5, 6, 7):
        await scenarios.bypass_case_distance_two(env, set_index)
    await env.settle()
    env.finish("filter_bypass_at_distance_two")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def filter_victim_queue_progress(dut):
    """A drain holds all 32 recall trackers; a full set waits in the victim queue and is served."""
    env = await started(dut)
    await scenarios.victim_queue_case(env)
    env.finish("filter_victim_queue_progress")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def victim_queue_all_trackers_busy(dut):
    """32 victim recalls held and eight more full sets queued, all served once RecallAcks flow."""
    env = await started(dut)
    await scenarios.victim_queue_all_busy(env)
    env.finish("victim_queue_all_trackers_busy")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def full_set_recall_under_way(dut):
    """New regions park on a full set while its victim recalls, then replay after the wake."""
    env = await started(dut)
    await scenarios.full_set_recall_under_way(env, 9)
    env.finish("full_set_recall_under_way")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def lookups_around_recall_ack(dut):
    """Lookups of a recalled region in every cycle around its RecallAck."""
    env = await started(dut)
    env.held_share = 0.0
    await scenarios.lookups_around_recall_ack(env, 21)
    env.finish("lookups_around_recall_ack")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def untrusted_start(dut):
    """Every lookup host-held and every MemWrite granted until DeviceFlushDone."""
    env = await started(dut, trusted=False)
    await scenarios.untrusted_start(env)
    env.finish("untrusted_start")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def flush_done_at_once(dut):
    """DeviceFlushDone as soon as the link is up, during the set clear."""
    env = await started(dut, flush_delay=0)
    await scenarios.flush_done_at_once(env)
    env.finish("flush_done_at_once")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def lookup_latency_and_order(dut):
    """A lookup in every cycle among host requests: in order and within 8 cycles."""
    env = await started(dut)
    await scenarios.lookup_stream(env, 300)
    env.finish("lookup_latency_and_order")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset in mid-traffic, accesses offered in the first cycle after it, then normal traffic."""
    env = await started(dut)
    await scenarios.reset_in_traffic(env)
    env.finish("reset_in_traffic")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_around_recall_ack(dut):
    """One-edge resets on the edge after a RecallAck is taken and on a stray RecallAck."""
    env = await started(dut)
    await scenarios.reset_around_recall_ack(env)
    env.finish("reset_around_recall_ack")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reset_one_edge_in_traffic(dut):
    """The same with rst_n low for exactly one rising edge."""
    env = await started(dut)
    await scenarios.reset_in_traffic(env, reset_cycles=1)
    env.finish("reset_one_edge_in_traffic")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def duplicate_recall_ack(dut):
    """RecallAcks with no recall outstanding are protocol errors and change nothing."""
    env = await started(dut)
    await scenarios.duplicate_recall_ack(env, 11)
    env.finish("duplicate_recall_ack")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def link_down_resends_recalls(dut):
    """Recalls sent without a RecallAck are sent again once the link is back up."""
    env = await started(dut)
    await scenarios.link_down_resend(env)
    env.finish("link_down_resends_recalls")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def drain_with_traffic(dut):
    """A drain of three region ranges completes while host traffic runs outside it."""
    env = await started(dut)
    await scenarios.drain_with_traffic(env)
    env.finish("drain_with_traffic")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def grant_and_park_around_snapshot(dut):
    """Inserts into a region offered from two cycles before to 13 cycles after its drain: GRANTED with
    the line in the Recall's mask, or PARKED and granted again after the wake."""
    env = await started(dut)
    outcomes = await scenarios.grant_around_drain_pick(env, 12)
    dut._log.info(f"first results by offset: {outcomes}")
    env.finish("grant_and_park_around_snapshot")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def drain_under_inserts(dut):
    """A drain ends after one walk while host reads keep inserting regions of its range."""
    env = await started(dut)
    await scenarios.drain_under_inserts(env)
    env.finish("drain_under_inserts")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def lookups_behind_present_inserts(dut):
    """Lookups 0 to 6 cycles behind inserts of a line already present answer host-held."""
    env = await started(dut)
    await scenarios.lookups_behind_present_inserts(env, 13)
    env.finish("lookups_behind_present_inserts")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def drain_under_hop_stream(dut):
    """Host reads to the walked set in every cycle hold no drain past its bound."""
    env = await started(dut)
    await scenarios.drain_under_hop_stream(env, span=16, in_range=1)
    env.finish("drain_under_hop_stream")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def lookups_through_drain(dut):
    """A lookup in every cycle through a drain of an empty range and one that recalls an entry in every
    fourth set: the drain takes one lookup cycle in five and one more for each recall it starts."""
    env = await started(dut)
    await scenarios.lookups_through_drain(env)
    env.finish("lookups_through_drain")
