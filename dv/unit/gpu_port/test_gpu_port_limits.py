"""GPU port: full MSHRs and full waiter slots, with back-pressure."""

import cocotb

from dv.model.memory import CheckError

from gpu_port_cover import export
from gpu_port_env import MSHRS, WAITERS, GpuPortEnv, value
from gpu_port_traffic import CPU_BASE_LINE, line_address, sector_read

TIMEOUT_US = 600
STARTUP_CYCLES = 300


async def wait_for_stall(env, quiet=150, limit=20000):
    """Wait until no AR has been accepted and no request sent for `quiet` cycles."""
    last = (env.ar_accepted, len(env.host.log))
    still = 0
    for _ in range(limit):
        await env.wait_cycles(1)
        if (env.ar_accepted, len(env.host.log)) != last:
            last = (env.ar_accepted, len(env.host.log))
            still = 0
        else:
            still += 1
            if still >= quiet:
                return
    raise CheckError("AR acceptance never settled")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def full_mshrs(dut):
    """With every answer held, exactly 256 reads of distinct lines are taken; the rest wait on arready."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.hold_all = True
    env.req_ready_rate = 0.5
    issued = MSHRS + 40
    for index in range(issued):
        env.read(line_address(CPU_BASE_LINE + 0x1000 + 3 * index), 128, index % 1024, size=6)
    await wait_for_stall(env)
    mshrs = value(dut.mshr_count)
    sent = sum(len(requests) for requests in env.host.read_tags.values())
    if env.ar_accepted != MSHRS or mshrs != MSHRS:
        raise CheckError(f"with all answers held, {env.ar_accepted} reads were accepted and mshr_count is {mshrs}, "
                         f"expected {MSHRS} of each")
    if sent != MSHRS:
        raise CheckError(f"{sent} ReadSectors outstanding for {MSHRS} open MSHRs")
    if not value(dut.s_axi_arvalid) or value(dut.s_axi_arready):
        raise CheckError("AR is not waiting on arready with the MSHRs full")
    env.coverage.event("mshrs_full")
    env.axi_pauses(r=0.3)
    env.host.hold_all = False
    env.host.release(env.cycle)
    await env.drain(issued, 0, limit=40000)
    export("full_mshrs")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def full_waiters(dut):
    """With every answer held, exactly 1,024 reads of a few lines are taken; the rest wait on arready."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    env.set_granule(3)
    await env.wait_cycles(STARTUP_CYCLES)
    env.host.hold_all = True
    env.req_ready_rate = 0.5
    rng = env.rng
    lines = [CPU_BASE_LINE + 0x2000 + index for index in range(32)]
    issued = WAITERS + 60
    for index in range(issued):
        address, length, burst, size = sector_read(rng.choice(lines), rng.randrange(8))
        env.read(address, length, index % 1024, burst, size)
    await wait_for_stall(env)
    mshrs = value(dut.mshr_count)
    if env.ar_accepted != WAITERS:
        raise CheckError(f"with all answers held, {env.ar_accepted} reads were accepted, expected {WAITERS} "
                         f"(mshr_count {mshrs})")
    if mshrs > len(lines):
        raise CheckError(f"{mshrs} MSHRs open for reads of {len(lines)} lines at a 128-byte granule")
    if not value(dut.s_axi_arvalid) or value(dut.s_axi_arready):
        raise CheckError("AR is not waiting on arready with the waiter slots full")
    env.coverage.event("waiters_full")
    env.axi_pauses(r=0.3)
    env.host.hold_all = False
    env.host.release(env.cycle)
    await env.drain(issued, 0, limit=40000)
    export("full_waiters")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def full_mshrs_with_writes(dut):
    """Writes and reads share the 256 MSHRs: with every answer held, exactly 256 bursts of distinct lines
    are taken and AR and AW then wait."""
    env = GpuPortEnv(dut, watchdog_cycles=5000)
    await env.start()
    await env.wait_cycles(STARTUP_CYCLES)
    rng = env.rng
    env.host.hold_all = True
    env.host.hold_writes = True
    env.req_ready_rate = 0.5
    env.wrt_ready_rate = 0.5
    reads = writes = 0
    for index in range(MSHRS + 60):
        line = CPU_BASE_LINE + 0x3000 + 3 * index
        if index % 3 == 2:
            env.write(line_address(line), bytes(rng.getrandbits(8) for _ in range(128)), index % 1024, size=6)
            writes += 1
        else:
            env.read(line_address(line), 128, index % 1024, size=6)
            reads += 1
    last = None
    still = 0
    for _ in range(20000):
        await env.wait_cycles(1)
        now = (env.ar_accepted, env.aw_accepted, len(env.host.log), env.host.write_requests)
        still = still + 1 if now == last else 0
        last = now
        if still >= 150:
            break
    else:
        raise CheckError("AR and AW acceptance never settled")
    taken = env.ar_accepted + env.aw_accepted
    mshrs = value(dut.mshr_count)
    if taken != MSHRS or mshrs != MSHRS:
        raise CheckError(f"with all answers held, {env.ar_accepted} reads and {env.aw_accepted} writes were "
                         f"accepted and mshr_count is {mshrs}, expected {MSHRS} of each")
    waiting = []
    if env.ar_accepted < reads and not (value(dut.s_axi_arvalid) and not value(dut.s_axi_arready)):
        waiting.append("AR")
    if env.aw_accepted < writes and not (value(dut.s_axi_awvalid) and not value(dut.s_axi_awready)):
        waiting.append("AW")
    if waiting:
        raise CheckError(f"{' and '.join(waiting)} not waiting on ready with the MSHRs full")
    env.coverage.event("mshrs_full_with_writes")
    env.axi_pauses(r=0.3, b=0.3)
    env.host.hold_all = False
    env.host.hold_writes = False
    env.host.release(env.cycle)
    await env.drain(reads, writes, limit=40000)
    export("full_mshrs_with_writes")
