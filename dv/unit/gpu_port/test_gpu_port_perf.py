"""GPU port: sustained R rate for full-line and half-line reads without back-pressure."""

import os
from pathlib import Path

import cocotb

from dv.model.memory import CheckError

from gpu_port_cover import export
from gpu_port_env import GpuPortEnv
from gpu_port_traffic import CPU_BASE_LINE, line_address

TIMEOUT_US = 600
STARTUP_CYCLES = 300
READS = 600
# Beats left out at each end of the stream, for the start-up and the tail
EDGE_BEATS = 100
TARGET = 1.0
FLOOR = 0.98
HALF_READS = 1500
DAT_STALL_LIMIT = 4


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def r_throughput(dut):
    """Full-line reads of distinct lines keep R at one beat per cycle."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.delay = (10, 40)
    env.axi.read_if.r_channel.queue_occupancy_limit = 4 * READS
    for index in range(READS):
        env.read(line_address(CPU_BASE_LINE + 0xA000 + index), 128, index % 64, size=6)
    await env.drain(READS, 0, limit=40000)
    beats = env.r_beats
    if len(beats) != 2 * READS:
        raise CheckError(f"{len(beats)} R beats for {READS} full-line reads")
    window = beats[EDGE_BEATS:len(beats) - EDGE_BEATS]
    rate = (len(window) - 1) / (window[-1] - window[0])
    line = f"FIGURE r_beats_per_cycle {rate:.3f} target {TARGET}"
    env.log.info(line)
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    with open(folder / "figures.txt", "a") as figures:
        figures.write(line + "\n")
    if rate < FLOOR:
        raise CheckError(f"R carried {rate:.3f} beats per cycle, below {FLOOR}")
    export("r_throughput")


def longest_run(cycles, first, last):
    """Longest run of consecutive cycles in `cycles` between first and last."""
    longest = run = 0
    previous = None
    for cycle in cycles:
        if cycle < first or cycle > last:
            continue
        run = run + 1 if previous == cycle - 1 else 1
        longest = max(longest, run)
        previous = cycle
    return longest


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def r_throughput_64b(dut):
    """64-byte reads of the lower half of successive lines, each answered as soon as the data
    channel is free, keep R at one beat per cycle."""
    env = GpuPortEnv(dut)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    # Each answer is one data beat of sectors 0 to 3, queued the cycle after its request
    env.host.delay = (1, 1)
    env.axi.read_if.r_channel.queue_occupancy_limit = 4 * HALF_READS
    env.dat_stalls = []
    for index in range(HALF_READS):
        env.read(line_address(CPU_BASE_LINE + 0xC000 + index), 64, index % 64, size=6)
    await env.drain(HALF_READS, 0, limit=40000)
    if env.host.read_requests != HALF_READS or env.host.log[0].mask != 0x0F:
        raise CheckError(f"{env.host.read_requests} ReadSectors for {HALF_READS} reads of one half line each")
    beats = env.r_beats
    if len(beats) != HALF_READS:
        raise CheckError(f"{len(beats)} R beats for {HALF_READS} single-beat reads")
    window = beats[EDGE_BEATS:len(beats) - EDGE_BEATS]
    rate = (len(window) - 1) / (window[-1] - window[0])
    held = longest_run(env.dat_stalls, window[0], window[-1])
    stalled = sum(1 for cycle in env.dat_stalls if window[0] <= cycle <= window[-1])
    line = f"FIGURE r_beats_per_cycle_64b {rate:.3f} target {TARGET}"
    env.log.info(line)
    env.log.info(f"s_dat held back {stalled} cycles in the window, longest run {held}")
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    with open(folder / "figures.txt", "a") as figures:
        figures.write(line + "\n")
    if rate < FLOOR:
        raise CheckError(f"R carried {rate:.3f} beats per cycle for 64-byte reads, below {FLOOR}")
    if held > DAT_STALL_LIMIT:
        raise CheckError(f"s_dat held back {held} cycles in a row, over {DAT_STALL_LIMIT}")
    export("r_throughput_64b")
