"""Full-line GPU writes to CPU memory that each evict a dirty line keep the host-bound link busy.

Every write misses in the client cache and takes a way whose line is dirty,
so each one sends a WriteBack and two data beats to the home. The writeback
buffer must drain at the write rate, so that it is not what bounds the link.
"""

import cocotb

from env import scale
from dv.model import defs
from test_perf_stream import start_at_round_trip

TIMEOUT_US = 4000
# Lines of the client cache at 512 KB: 512 sets of 8 ways
CACHE_LINES = 4096
WRITEBACK_ENTRIES = 32
SAMPLE_CYCLES = 4


def line_bytes(line):
    return bytes((line * 7 + i) & 0xFF for i in range(defs.LINE_BYTES))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def dirty_eviction_stream(dut):
    """Both PHY delays at 24 cycles and the round trip of target (a), measured as perf_stream sets it."""
    base = 0x40000
    env = await start_at_round_trip(dut, base)

    # Fill every way of every set with a dirty line, then write lines that
    # evict them. Each write covers its whole line, so none asks for data.
    first = base + 0x10000
    warm = [first + i for i in range(CACHE_LINES)]
    count = int(2400 * scale())
    stream = [first + CACHE_LINES + i for i in range(count)]
    for line in warm + stream:
        env.write(line << defs.LINE_SHIFT, line_bytes(line), size=6)
    client = dut.u_host.u_client
    while env.gpu.writes_done < len(warm) + 300:
        await env.wait_cycles(8)
    writebacks_before = env.home.stats["writebacks"]
    writes_before = env.gpu.writes_done
    dut.meter_enable.value = 1
    samples = 0
    buffer_full = 0
    buffer_peak = 0
    mshr_full = 0
    while env.gpu.writes_done < len(warm) + count - 300:
        await env.wait_cycles(SAMPLE_CYCLES)
        held = bin(int(client.u_wbuf.valid_reg.value)).count("1")
        buffer_peak = max(buffer_peak, held)
        buffer_full += held == WRITEBACK_ENTRIES
        mshr_full += not int(client.u_mshr.free_any.value)
        samples += 1
    dut.meter_enable.value = 0
    writebacks = env.home.stats["writebacks"] - writebacks_before
    writes = env.gpu.writes_done - writes_before
    await env.drain(limit=60000)
    cycles = int(dut.to_host_cycles.value)
    busy = int(dut.to_host_busy_flits.value) / max(cycles, 1)
    full_share = buffer_full / max(samples, 1)
    dut._log.info(f"{cycles} cycles measured, {int(dut.to_host_busy_flits.value)} busy flits, "
                  f"{int(dut.to_host_data_slots.value)} data slots, {writes} writes done, {writebacks} writebacks; "
                  f"writeback buffer peak {buffer_peak} entries, full in {full_share:.3f} of samples; "
                  f"client MSHRs all in use in {mshr_full / max(samples, 1):.3f} of samples; {env.summary()}")
    # The link would carry 1 / 2.25 full-line writes a cycle; what bounds the
    # rate below that is the client's write misses, not the writeback buffer
    print(f"FIGURE host_bound_link_busy_dirty_writes {busy:.3f} writes_per_cycle {writes / max(cycles, 1):.3f}",
          flush=True)
    print(f"FIGURE writeback_buffer_full_share {full_share:.3f} target 0.000", flush=True)
    assert env.gpu.writes_done == env.gpu.write_count
    assert env.gpu.slverr_writes == 0, f"{env.gpu.slverr_writes} writes failed"
    # every write in the window evicted a dirty line
    assert writebacks >= 0.9 * writes, f"{writebacks} writebacks for {writes} writes"
    assert full_share == 0, f"the writeback buffer was full in {full_share:.3f} of the samples"
