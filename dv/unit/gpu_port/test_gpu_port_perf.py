"""GPU port: sustained R rate for full-line reads without back-pressure."""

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
