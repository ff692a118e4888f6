"""Client tests at a 64 KB cache: every MSHR in use."""

import os

import cocotb

import client_cover
from client_env import ClientEnv, TestbenchError
from dv.model import defs

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
MSHRS = 128
BASE = 0x20000


async def fill_mshrs(env, issue, count, what):
    env.home.ddr_latency = 1200
    env.watchdog = 2500
    for index in range(count):
        issue(BASE + index)
    start_reads = env.fabric.max_reads
    still = 0
    last = -1
    while still < 150:
        await env.cycles(1)
        now = len(env.fabric.client_reads)
        still = still + 1 if now == last else 0
        last = now
    if env.fabric.max_reads != MSHRS:
        raise TestbenchError(f"{what}: {env.fabric.max_reads} read requests outstanding at the home "
                             f"(from {start_reads}), expected exactly {MSHRS}")
    await env.drain(limit=8000)
    env.home.ddr_latency = 20


@cocotb.test()
async def mshrs_full_reads(dut):
    """160 misses to distinct lines against a slow home: 128 RdShared outstanding, the rest wait."""
    env = ClientEnv(dut, SEED, extra_sector_rate=0.0)
    await env.start()
    await fill_mshrs(env, lambda line: env.read(line, 0x01), 160, "reads")
    for index in range(160):
        env.read(BASE + index, 0xFF)
    await env.drain()
    client_cover.export("mshrs_full_reads")
    env.dut._log.info(env.summary())


@cocotb.test()
async def mshrs_full_writes(dut):
    """160 partial writes to distinct absent lines: 128 RdUnique outstanding, then every line read back."""
    env = ClientEnv(dut, SEED + 1, extra_sector_rate=0.0)
    await env.start()
    await fill_mshrs(env, lambda line: env.write(line, {5: 0xA5, 40: 0x5A}), 160, "writes")
    for index in range(160):
        env.read(BASE + 0x1000 + index, 0x01)
    await env.drain()
    for index in range(160):
        env.read(BASE + index, 0xFF)
    await env.drain()
    client_cover.export("mshrs_full_writes")
    env.dut._log.info(env.summary())


@cocotb.test()
async def mshrs_full_snoops(dut):
    """With all 128 MSHRs waiting on a slow home, snoops of held lines and of lines with misses queued are answered."""
    env = ClientEnv(dut, SEED + 2, extra_sector_rate=0.0)
    await env.start()
    home = env.home
    held = [BASE + 0x4000 + index for index in range(16)]
    for line in held:
        env.read(line, 0xFF)
    await env.drain()
    for line in held[8:]:
        env.write(line, {16 * sector + offset: env.rng.getrandbits(8) for sector in (1, 6) for offset in range(16)})
    await env.drain()

    # the probes reach the home first and wait there while the misses fill every MSHR
    home.ddr_latency = 1500
    home.serve_delay = 300
    env.watchdog = 2500
    answered = {}

    def observe(direction, name, beat):
        if direction == "out" and name == "rsp" and beat.op == defs.FAB_SNP_RESP:
            answered[beat.line] = len(env.fabric.client_reads)
    env.fabric.observers.append(observe)
    snooped = held + [BASE + index for index in range(0, 160, 16)]
    for index, line in enumerate(snooped):
        home.probe(line, bool(index % 2))
    await env.cycles(2)
    for index in range(160):
        env.read(BASE + index, 0x01)
    await env.wait_for(lambda: len(answered) == len(snooped), 1000, "SnpResp for every snoop")
    home.serve_delay = 0
    full = [line for line, outstanding in answered.items() if outstanding == MSHRS]
    if len(full) != len(snooped):
        raise TestbenchError(f"only {len(full)} of {len(snooped)} snoops were answered with all MSHRs in use")
    client_cover.event("snoop_vs_full_mshrs")
    await env.drain(limit=8000)
    home.ddr_latency = 20
    for line in held + [BASE + index for index in range(160)]:
        env.read(line, 0xFF)
    await env.drain()
    client_cover.export("mshrs_full_snoops")
    env.dut._log.info(env.summary())
