"""Client tests: hits, misses, writes, snoops against misses and writebacks, full queues and reset."""

import os

import cocotb

import client_cover
from client_env import ClientEnv, TestbenchError
from dv.model import defs

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SCALE = int(os.environ.get("RK_TEST_SCALE", "1"))

# Lines that share every index bit below 64, so they meet in one set at any size up to 64 sets
SET_STRIDE = 64
BASE = 0x1000


def same_set(line, count):
    return [line + SET_STRIDE * (index + 1) for index in range(count)]


async def finish(env, name):
    await env.drain()
    client_cover.export(name)
    env.dut._log.info(env.summary())


async def read_wait(env, line, mask, limit=3000):
    env.read(line, mask)
    await env.drain(limit)


def whole_line(env):
    return {offset: env.rng.getrandbits(8) for offset in range(defs.LINE_BYTES)}


async def evict(env, line):
    """Push `line` out of the client by reading lines of its set."""
    for other in same_set(line, 12):
        env.read(other, 0x01)
    await env.drain()


@cocotb.test()
async def hits_misses_partial(dut):
    """Misses, hits and partial hits, single sectors to whole lines, and follow-ups on one tag."""
    env = ClientEnv(dut, SEED, extra_sector_rate=0.0)
    await env.start()
    await env.cycles(40)
    for name, count in env.fabric.credit_seen.items():
        if count < 1:
            raise TestbenchError(f"no {name} credit returned within 40 cycles of reset")
    lines = [BASE + index for index in range(24)]
    for line in lines:
        await read_wait(env, line, 0x03)
    for line in lines:
        env.read(line, 0x03)
    await env.drain()
    for line in lines:
        client_cover.event("partial_hit")
        env.read(line, 0xFF)
    await env.drain()
    for _ in range(150 * SCALE):
        env.read(env.rng.choice(lines), env.rng.randint(1, 255))
    await env.drain()

    # follow-ups: disjoint masks under one tag, answers in any order
    for line in lines[:8]:
        tag = env.read(line + 0x100, 0x0F)
        env.read(line + 0x100, 0xF0, tag=tag)
        client_cover.event("follow_up_same_tag")
    await finish(env, "hits_misses_partial")


@cocotb.test()
async def byte_masked_writes(dut):
    """Full and partial sector writes to held and absent lines, each read back."""
    env = ClientEnv(dut, SEED + 1)
    await env.start()
    lines = [BASE + 0x200 + index for index in range(16)]
    for line in lines[:8]:
        await read_wait(env, line, 0xFF)
    for round_index in range(3 * SCALE):
        for line in lines:
            env.write(line, env.random_write(line, partial_rate=0.5 if round_index else 0.0))
        await env.drain()
        for line in lines:
            env.read(line, 0xFF)
        await env.drain()
    # back to back writes of one line are performed in arrival order
    for line in lines[:4]:
        for _ in range(4):
            env.write(line, env.random_write(line))
        env.read(line, 0xFF)
    await env.drain()
    for line in lines[:4]:
        env.read(line, 0xFF)
    await finish(env, "byte_masked_writes")


async def snoop_meets_read(env, line, gpu_write, cpu, invalidate):
    """Let a home snoop of `line` reach the client while its own RdShared or RdUnique waits behind it."""
    env.home.serve_delay = 60
    if invalidate:
        done = env.home.probe(line, True)
    else:
        done = env.spawn(env.cpu_access(cpu, line))
    if gpu_write:
        env.write(line, env.random_write(line))
    else:
        env.read(line, 0xFC)
    await env.wait_event(done, 3000, f"home snoop of line {line:#x}")
    await env.drain()
    env.home.serve_delay = 0
    env.read(line, 0xFF)
    await env.drain()


@cocotb.test()
async def snoops_against_misses(dut):
    """SnpShared and SnpInvalid while the client's RdShared or RdUnique of the line is outstanding."""
    env = ClientEnv(dut, SEED + 2, extra_sector_rate=0.0)
    await env.start()
    cpu = env.home.cpus[0]
    cases = [(gpu_write, invalidate) for gpu_write in (False, True) for invalidate in (False, True)]
    line = BASE + 0x400
    for _ in range(2 * SCALE):
        for gpu_write, invalidate in cases:
            await read_wait(env, line, 0x03)
            await snoop_meets_read(env, line, gpu_write, cpu, invalidate)
            # the CPU stores after its snoop: the client must not keep the old sectors
            if invalidate:
                await env.wait_event(env.spawn(env.cpu_access(cpu, line, whole_line(env))), 3000, "CPU store")
                await read_wait(env, line, 0xFF)
            line += 1
    counts = env.fabric.counts
    for name in ("snp_shared_vs_rd_shared_in_flight", "snp_invalid_vs_rd_shared_in_flight",
                 "snp_shared_vs_rd_unique_in_flight", "snp_invalid_vs_rd_unique_in_flight"):
        if not counts.get(name):
            raise TestbenchError(f"no {name.replace('_', ' ')} was produced")
    await finish(env, "snoops_against_misses")


@cocotb.test()
async def snoops_against_writebacks(dut):
    """A snoop that takes a line whose WriteBack waits at the home; the WriteBack is then stale."""
    env = ClientEnv(dut, SEED + 3, extra_sector_rate=0.0)
    await env.start()
    cpu = env.home.cpus[1]
    line = BASE + 0x600
    for round_index in range(4 * SCALE):
        invalidate = bool(round_index % 2)
        env.write(line, env.random_write(line))
        await env.drain()
        env.home.serve_delay = 80
        done = env.home.probe(line, True) if invalidate else env.spawn(env.cpu_access(cpu, line))
        for other in same_set(line, 12):
            env.read(other, 0x01)
        await env.wait_event(done, 4000, f"snoop of line {line:#x}")
        await env.drain()
        env.home.serve_delay = 0
        await read_wait(env, line, 0xFF)
        await env.wait_event(env.spawn(env.cpu_access(cpu, line)), 3000, "CPU load")
        line += 1
    if not (env.fabric.counts.get("snp_shared_vs_writeback_in_flight")
            or env.fabric.counts.get("snp_invalid_vs_writeback_in_flight")):
        raise TestbenchError("no snoop reached the home while a WriteBack of its line was outstanding")
    await finish(env, "snoops_against_writebacks")


@cocotb.test()
async def data_loss_case(dut):
    """A CPU holds the line Modified with every sector dirty; a GPU write of one whole sector keeps the other seven."""
    env = ClientEnv(dut, SEED + 4, extra_sector_rate=0.0)
    await env.start()
    cpu = env.home.cpus[0]
    for index in range(4 * SCALE):
        line = BASE + 0x800 + index
        await env.wait_event(env.spawn(env.cpu_access(cpu, line, whole_line(env))), 3000, "CPU store")
        sector = index % defs.SECTORS
        env.write(line, {16 * sector + offset: env.rng.getrandbits(8) for offset in range(16)})
        await env.drain()
        client_cover.event("data_loss_case")
        await read_wait(env, line, 0xFF)
        # on eviction the seven moved sectors go back with the written one
        await evict(env, line)
        await env.wait_event(env.spawn(env.cpu_access(cpu, line)), 3000, "CPU load")
        await read_wait(env, line, 0xFF)
    if not env.fabric.counts.get("fill_with_dirty_sectors"):
        raise TestbenchError("no fill carried a previous owner's dirty sectors")
    await finish(env, "data_loss_case")


@cocotb.test()
async def writeback_buffer_full(dut):
    """Dirty evictions with WbAck held back fill all 32 writeback entries; nothing is lost."""
    env = ClientEnv(dut, SEED + 5, wb_ack_delay=700, extra_sector_rate=0.0)
    env.watchdog = 2000
    await env.start()
    lines = [BASE + 0xA00 + index for index in range(64)]
    written = {}
    for line in lines:
        written[line] = env.write(line, env.random_write(line, partial_rate=0.3))
    await env.drain()
    others = [BASE + 0xC00 + index for index in range(80)]
    for line in others:
        env.read(line, 0x01)
    await env.drain(limit=30000)
    if env.fabric.max_writebacks != 32:
        raise TestbenchError(f"at most {env.fabric.max_writebacks} WriteBacks outstanding, expected exactly 32")
    env.home.wb_ack_delay = 0
    for line in lines:
        env.read(line, 0xFF)
    await finish(env, "writeback_buffer_full")


async def random_mixed(env, name, operations, lines, cpu_operations):
    rng = env.rng
    for cpu in env.home.cpus:
        env.sched.spawn(env.cpu_agent(cpu, lines, cpu_operations))
    for _ in range(operations):
        while env.link_outstanding() > 48:
            await env.cycles(1)
        line = rng.choice(lines)
        if rng.random() < 0.35:
            env.write(line, env.random_write(line))
        else:
            env.read(line, rng.randint(1, 255))
        if rng.random() < 0.3:
            await env.cycles(rng.randint(1, 6))
    await env.drain(limit=40000)
    await finish(env, name)


@cocotb.test()
async def random_backpressure(dut):
    """Random reads, writes, CPU loads, stores and evictions with back-pressure on every channel."""
    env = ClientEnv(dut, SEED + 6)
    env.link.req_gap = 0.2
    env.link.wrt_gap = 0.2
    env.link.dat_ready_rate = 0.6
    env.link.rsp_ready_rate = 0.6
    env.fabric.hold_rate = 0.3
    env.fabric.send_gap_rate = 0.2
    await env.start()
    lines = [BASE + 0xE00 + SET_STRIDE * (index % 4) + index // 4 for index in range(96)]
    await random_mixed(env, "random_backpressure", 500 * SCALE, lines, 40 * SCALE)


@cocotb.test()
async def scarce_credits(dut):
    """One credit on every fabric channel into the home, returned slowly, under mixed traffic."""
    env = ClientEnv(dut, SEED + 7)
    env.fabric.initial = {name: 1 for name in env.fabric.initial}
    env.fabric.hold_rate = 0.6
    env.link.dat_ready_rate = 0.8
    await env.start()
    lines = [BASE + 0x1200 + index for index in range(80)]
    await random_mixed(env, "scarce_credits", 300 * SCALE, lines, 25 * SCALE)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset under traffic; the home poisons what the client owned, and a request waits in the first cycle after."""
    env = ClientEnv(dut, SEED + 8)
    await env.start()
    lines = [BASE + 0x1400 + index for index in range(40)]
    for line in lines[:20]:
        env.write(line, env.random_write(line))
    await env.drain()
    for line in lines:
        env.read(line, env.rng.randint(1, 255))
        env.write(env.rng.choice(lines), env.random_write(line))
    await env.cycles(40)
    env.reset(6)
    await env.cycles(3)
    # offered through reset, taken once ready rises
    env.read(lines[25], 0xFF)
    await env.wait_for(lambda: env.rst_value == 1, 50, "reset release")
    await env.drain()
    if not env.first_cycle_taken and env.link.req_taken == 0:
        raise TestbenchError("no request was taken after reset")
    for line in lines:
        env.read(line, 0xFF)
    await env.drain()
    for line in lines[20:]:
        env.write(line, env.random_write(line))
    await env.drain()
    for line in lines[20:]:
        env.read(line, 0xFF)
    await finish(env, "reset_in_traffic")


@cocotb.test()
async def link_down_orphans(dut):
    """Requests taken before a link down are finished locally and never answered; new ones are served."""
    env = ClientEnv(dut, SEED + 9, ddr_latency=200)
    await env.start()
    lines = [BASE + 0x1600 + index for index in range(32)]
    for line in lines[:16]:
        env.read(line, env.rng.randint(1, 255))
        env.write(lines[16 + line % 16], env.random_write(line))
    await env.cycles(60)
    env.link_drop(30)
    await env.cycles(5)
    await env.wait_for(lambda: env.link_is_up, 100, "link up again")
    env.home.ddr_latency = 20
    await env.cycles(400)
    for line in lines:
        env.read(line, 0xFF)
    await env.drain()
    for line in lines:
        env.write(line, env.random_write(line))
    await env.drain()
    for line in lines:
        env.read(line, 0xFF)
    await finish(env, "link_down_orphans")
