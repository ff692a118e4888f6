"""Filter occupancy and recall rate under CPU access to GPU memory, from the filter counters."""

import cocotb

from env import Loopback, scale
from test_gpu_memory import FILTER_ENTRIES, filter_entries, gpu_traffic, mixed_lines
from dv.model import defs

TIMEOUT_US = 4000
SAMPLE_CYCLES = 400


async def sample_occupancy(env, samples, running):
    while running["on"]:
        samples.append(await env.dev_regs.read("FILTER_VALID"))
        await env.wait_cycles(SAMPLE_CYCLES)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def filter_occupancy_and_recalls(dut):
    """Use case 2 traffic over 160 regions of a 64-entry filter; the device and host counters must agree
    with the recalls and host requests seen on the link."""
    env = Loopback(dut)
    await env.start()
    assert filter_entries(dut) == FILTER_ENTRIES
    await env.dev_regs.write("CNT_CONTROL", env.dev_regs.field("CNT_CLEAR", 2))
    await env.host_regs.write("CNT_CONTROL", env.host_regs.field("CNT_CLEAR", 2))
    start = env.cycle
    samples = []
    running = {"on": True}
    sampler = cocotb.start_soon(sample_occupancy(env, samples, running))
    lines = mixed_lines(env, regions=160)
    env.home.start_cpus(lines, operations=int(120 * scale()), store_lines=lines, think=30, skip_gpu_writes=True)
    await gpu_traffic(env, lines, int(500 * scale()))
    await env.settle(limit=80000)
    running["on"] = False
    await sampler
    cycles = env.cycle - start
    env.filter.check_quiet()

    device = {name: await env.dev_regs.read(name) for name in (
        "FILTER_VALID", "FILTER_HIGH", "CNT_RECALLS", "CNT_RECALLS_DONE", "RECALLS_IN_FLIGHT",
        "CNT_VICTIM_WAITS", "CNT_HOST_REQS", "CNT_HOST_PARKED")}
    host = {name: await env.host_regs.read(name) for name in (
        "CNT_PROXY_READS", "CNT_PROXY_CLAIMS", "CNT_PROXY_WRITES", "CNT_RECALLS_RX", "CNT_RECALL_LINES",
        "HOST_RECALLS_IN_FLIGHT")}
    dut._log.info(f"device counters {device}; host counters {host}; {env.summary()}")
    model = env.filter
    stats = env.home.stats
    expected = {
        "device CNT_RECALLS": (device["CNT_RECALLS"], model.recalls_started),
        "device CNT_RECALLS_DONE": (device["CNT_RECALLS_DONE"], model.recalls_done),
        "device CNT_HOST_REQS": (device["CNT_HOST_REQS"], model.host_requests),
        "device RECALLS_IN_FLIGHT": (device["RECALLS_IN_FLIGHT"], 0),
        "host CNT_PROXY_READS": (host["CNT_PROXY_READS"], stats[f"proxy_op{defs.FAB_MEM_RD}"]),
        "host CNT_PROXY_CLAIMS": (host["CNT_PROXY_CLAIMS"], stats[f"proxy_op{defs.FAB_MEM_CLAIM}"]),
        "host CNT_PROXY_WRITES": (host["CNT_PROXY_WRITES"], stats[f"proxy_op{defs.FAB_MEM_WR}"]),
        "host CNT_RECALLS_RX": (host["CNT_RECALLS_RX"], model.recalls_started),
        "host CNT_RECALL_LINES": (host["CNT_RECALL_LINES"], stats["recall_lines"]),
        "host HOST_RECALLS_IN_FLIGHT": (host["HOST_RECALLS_IN_FLIGHT"], 0),
    }
    wrong = {name: pair for name, pair in expected.items() if pair[0] != pair[1]}
    assert not wrong, f"counters (read, expected): {wrong}"
    assert device["FILTER_VALID"] <= device["FILTER_HIGH"] <= FILTER_ENTRIES, \
        f"FILTER_VALID {device['FILTER_VALID']}, FILTER_HIGH {device['FILTER_HIGH']}"
    assert max(samples) <= device["FILTER_HIGH"], f"FILTER_VALID read {max(samples)} above FILTER_HIGH"

    occupancy = sum(samples) / max(len(samples), 1) / FILTER_ENTRIES
    per_request = device["CNT_RECALLS"] / max(device["CNT_HOST_REQS"], 1)
    per_kilocycle = 1000 * device["CNT_RECALLS"] / max(cycles, 1)
    print(f"FIGURE filter_occupancy_mean {occupancy:.3f} target none", flush=True)
    print(f"FIGURE filter_high {device['FILTER_HIGH']} target <= {FILTER_ENTRIES}", flush=True)
    print(f"FIGURE recalls_per_host_request {per_request:.3f} target none", flush=True)
    print(f"FIGURE recalls_per_1000_cycles {per_kilocycle:.2f} target none", flush=True)
    print(f"FIGURE host_requests_parked {device['CNT_HOST_PARKED']} target none", flush=True)
    assert device["CNT_RECALLS"] >= 20, "the 64-entry filter hardly recalled"
    env.finish("filter_occupancy_and_recalls")
