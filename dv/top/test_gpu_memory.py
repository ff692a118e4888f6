"""CPU access to GPU memory with the filter cut to 64 entries, and GPU accesses of the same lines."""

import cocotb

from env import INJECT_RATE, Loopback, scale
from dv.model import defs

TIMEOUT_US = 4000
FILTER_ENTRIES = 64


def filter_entries(dut):
    return int(dut.FILTER_ENTRIES.value)


async def gpu_traffic(env, lines, count, write_rate=0.3, gap=4):
    for _ in range(count):
        env.l1.random_op(lines, write_rate)
        await env.wait_cycles(env.rng.randint(1, gap))


def mixed_lines(env, regions, lines_per_region=3):
    """Lines spread over many more regions than the filter holds, with a few lines in each."""
    base = env.gpu_lines(1)[0]
    lines = []
    for region in range(regions):
        first = base + region * defs.REGION_LINES
        lines.extend(first + offset for offset in env.rng.sample(range(defs.REGION_LINES), lines_per_region))
    return lines


async def run_mixed(env, regions, gpu_ops, cpu_ops):
    assert filter_entries(env.dut) == FILTER_ENTRIES, f"top built with {filter_entries(env.dut)} filter entries"
    lines = mixed_lines(env, regions)
    env.home.start_cpus(lines, operations=cpu_ops, store_lines=lines, think=30, skip_gpu_writes=True)
    await gpu_traffic(env, lines, gpu_ops)
    await env.settle(limit=80000)
    env.check_link_quiet()
    env.filter.check_quiet()
    env.dut._log.info(env.summary())
    return lines


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cpu_and_gpu_mixed(dut):
    """Random CPU reads and writes of GPU memory from four CPU caches, with GPU reads and writes of the
    same lines, over 160 regions of a 64-entry filter: recalls never stop, invariants every cycle."""
    env = Loopback(dut)
    await env.start()
    await run_mixed(env, regions=160, gpu_ops=int(600 * scale()), cpu_ops=int(120 * scale()))
    cpus = env.home.cpus
    assert sum(cpu.loads for cpu in cpus) and sum(cpu.stores for cpu in cpus), "no CPU load or store completed"
    assert env.filter.recalls_done >= 20, f"only {env.filter.recalls_done} recalls completed"
    assert env.filter.trusted, (f"the filter never became trusted (no DeviceFlushDone after bring-up), so all "
                                f"{env.l1.lookups} lookups answered host-held")
    assert env.l1.direct_reads and env.l1.link_reads and env.l1.link_writes, \
        "the GPU did not use both the direct and the link path"
    assert env.home.stats[f"proxy_op{defs.FAB_MEM_WR}"], "no posted write reached the proxy"
    assert env.invariant_checks > 1000
    env.finish("cpu_and_gpu_mixed")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cpu_and_gpu_mixed_crc_errors(dut):
    """The same traffic with random CRC errors in both link directions."""
    env = Loopback(dut, transmit_logs=True)
    await env.start()
    env.inject("to_host", INJECT_RATE, rate=600)
    env.inject("to_device", INJECT_RATE, rate=600)
    await run_mixed(env, regions=120, gpu_ops=int(400 * scale()), cpu_ops=int(80 * scale()))
    corrupted = int(dut.to_host_corrupted_count.value) + int(dut.to_device_corrupted_count.value)
    assert int(dut.to_host_corrupted_count.value) and int(dut.to_device_corrupted_count.value), \
        "no flit was corrupted in one of the directions"
    env.inject("to_host", 0)
    env.inject("to_device", 0)
    await env.check_flit_delivery()
    await env.check_crc_counters()
    assert env.filter.recalls_done >= 10, f"only {env.filter.recalls_done} recalls completed"
    dut._log.info(f"{corrupted} flits corrupted")
    env.coverage.event("crc_error_to_host")
    env.coverage.event("crc_error_to_device")
    env.finish("cpu_and_gpu_mixed_crc_errors")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def shared_fill_over_dirty_client_line(dut):
    """The mixed traffic with CRC errors under seed 142584, whatever the run's seed. A GPU write turns the
    client's E copy of a GPU line into M, a GPU read of the line then gets E again from the home, and
    a CPU load snoops the line. The client must keep the line's dirty bytes as owner."""
    env = Loopback(dut, seed=142584, transmit_logs=True)
    await env.start()
    env.inject("to_host", INJECT_RATE, rate=600)
    env.inject("to_device", INJECT_RATE, rate=600)
    await run_mixed(env, regions=120, gpu_ops=800, cpu_ops=160)
    env.inject("to_host", 0)
    env.inject("to_device", 0)
    await env.check_flit_delivery()
    await env.check_crc_counters()
    env.finish("shared_fill_over_dirty_client_line")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def proxy_order_on_one_line(dut):
    """Posted writes and reads of one line keep their order end to end: a CPU store, its eviction (MemWr),
    and at once a read by another CPU (MemRd), many times on a few lines, with GPU reads between."""
    env = Loopback(dut)
    await env.start()
    lines = env.gpu_lines(4, base=0x400)
    cpus = [cpu.name for cpu in env.home.cpus]
    for round_index in range(int(24 * scale())):
        line = lines[round_index % len(lines)]
        writer, reader = env.rng.sample(cpus, 2)
        data = {env.rng.randrange(defs.LINE_BYTES): env.rng.getrandbits(8) for _ in range(12)}
        stored = env.home.cpu_write(writer, line, data)
        await env.wait_until(lambda: stored.fired, 20000, f"store of round {round_index}")
        evicted = env.home.cpu_flush(writer, line)
        result = []
        loaded = env.home.cpu_read(reader, line, result)
        await env.wait_until(lambda: evicted.fired and loaded.fired, 20000, f"eviction and load of round {round_index}")
        assert result and result[0] is not None, f"round {round_index}: the load of line {line:#x} failed"
        for offset, value in data.items():
            assert result[0][offset] == value, f"round {round_index}: byte {offset} of line {line:#x} lost"
        env.home.cpu_flush(reader, line)
        env.l1.read(line)
    await env.settle()
    env.filter.check_quiet()
    assert env.home.stats[f"proxy_op{defs.FAB_MEM_WR}"] >= 12
    env.finish("proxy_order_on_one_line")
