"""Use case 2 with a 64-entry filter and four recall trackers, so full sets wait in the victim queue."""

import cocotb
from cocotb.triggers import RisingEdge

from env import GPU_BASE_LINE, Loopback, scale
from test_gpu_memory import FILTER_ENTRIES, filter_entries, run_mixed
from dv.model import defs

TIMEOUT_US = 4000


async def count_recalls(env, seen, running):
    while running["on"]:
        await RisingEdge(env.dut.clk)
        seen["most"] = max(seen["most"], len(env.filter.recalls))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def victim_queue_under_mixed_traffic(dut):
    """CPU and GPU traffic over 160 regions: at most four recalls are out at once, sets are queued for a
    tracker, and every invariant holds every cycle."""
    env = Loopback(dut)
    await env.start()
    trackers = int(dut.RECALL_TRACKERS.value)
    assert filter_entries(dut) == FILTER_ENTRIES and trackers == 4, \
        f"top built with {filter_entries(dut)} filter entries and {trackers} recall trackers"
    await env.dev_regs.write("CNT_CONTROL", env.dev_regs.field("CNT_CLEAR", 2))
    seen = {"most": 0}
    running = {"on": True}
    counter = cocotb.start_soon(count_recalls(env, seen, running))
    await run_mixed(env, regions=160, gpu_ops=int(600 * scale()), cpu_ops=int(120 * scale()))
    waits_after_mixed = await env.dev_regs.read("CNT_VICTIM_WAITS")

    # Every set is full now. With RecallLine held at the home, a new region in each of six sets takes the
    # four trackers, and the last two sets must wait in the victim queue.
    sets = FILTER_ENTRIES // defs.FILTER_WAYS
    base_region = GPU_BASE_LINE // defs.REGION_LINES
    regions = [region for region, lines in env.filter.covered.items() if lines]
    full = sum(1 for set_index in range(6)
               if sum(1 for region in regions if (region - base_region) % sets == set_index) == defs.FILTER_WAYS)
    assert full > trackers, f"only {full} of the six sets are full after the mixed traffic"
    held = {"on": True}
    env.home.recall_gate = lambda line: not held["on"]
    cpus = [cpu.name for cpu in env.home.cpus]
    reads = []
    for set_index in range(6):
        line = env.set_lines(FILTER_ENTRIES, set_index, 1, first_region=40 + set_index)[0]
        reads.append(env.home.cpu_read(cpus[set_index % 4], line, []))
        await env.wait_cycles(30)
    await env.wait_until(lambda: len(env.filter.recalls) >= trackers, 20000, "every recall tracker busy")
    await env.wait_cycles(400)
    queued = await env.dev_regs.read("CNT_VICTIM_WAITS") - waits_after_mixed
    in_flight = await env.dev_regs.read("RECALLS_IN_FLIGHT")
    held["on"] = False
    await env.wait_until(lambda: all(read.fired for read in reads), 40000, "the six reads of new regions")
    await env.settle(limit=80000)
    env.filter.check_quiet()
    running["on"] = False
    await counter
    assert in_flight == trackers, f"RECALLS_IN_FLIGHT {in_flight} with RecallLine held, expected {trackers}"
    assert queued == full - trackers, \
        f"{queued} sets queued for a tracker while four recalls were held, expected {full - trackers}"

    device = {name: await env.dev_regs.read(name) for name in (
        "CNT_RECALLS", "CNT_RECALLS_DONE", "RECALLS_IN_FLIGHT", "CNT_VICTIM_WAITS")}
    dut._log.info(f"device counters {device}, at most {seen['most']} recalls out on the link")
    assert seen["most"] <= trackers, f"{seen['most']} recalls out at once with {trackers} trackers"
    assert device["CNT_VICTIM_WAITS"] > 0, "no set waited in the victim queue"
    assert device["CNT_RECALLS"] == device["CNT_RECALLS_DONE"] == env.filter.recalls_done, \
        f"recall counters {device}, {env.filter.recalls_done} RecallAcks seen"
    assert device["RECALLS_IN_FLIGHT"] == 0
    assert env.filter.recalls_done >= 20, f"only {env.filter.recalls_done} recalls completed"
    assert env.invariant_checks > 1000
    env.finish("victim_queue_under_mixed_traffic")
