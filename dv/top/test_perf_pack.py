"""Target (b): packed data efficiency within one point of n/(n+16), with no idle flit inside a packet."""

import cocotb

from env import Loopback, scale
from dv.model import defs

TIMEOUT_US = 3000
TOLERANCE = 0.01
# Full lines come back as two R beats for nine slots, faster than the link drains them,
# so only there is the link itself full. Other sizes print their fill for information.
SATURATING = (128,)


def read_counters(dut):
    return {name: int(getattr(dut, f"to_device_{name}").value)
            for name in ("cycles", "busy_flits", "header_slots", "data_slots", "empty_slots", "stalls")}


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def packed_efficiency(dut):
    """Streams of n-byte reads for n = 16 to 128, measured on the device-bound link."""
    env = Loopback(dut, link_monitor=False, backpressure=0, ddr_latency=4, to_host_delay=4,
                   to_device_delay=4, fabric_hold=0.0)
    env.home.extra_sector_rate = 0.0
    await env.start()
    await env.set_granule(0)
    failures = []
    base = 0x80000
    count = int(600 * scale())
    for sectors in range(1, 9):
        n = 16 * sectors
        lines = [base + i for i in range(count)]
        base += count
        for line in lines:
            if n == 128:
                env.read(line << defs.LINE_SHIFT, 2, 6)
            elif n == 64:
                env.read(line << defs.LINE_SHIFT, 1, 6)
            else:
                env.read(line << defs.LINE_SHIFT, sectors, 4)
        done_before = env.gpu.reads_done
        while env.gpu.reads_done < done_before + 100:
            await env.wait_cycles(4)
        start = read_counters(dut)
        dut.meter_enable.value = 1
        while env.gpu.reads_done < done_before + count - 100:
            await env.wait_cycles(4)
        dut.meter_enable.value = 0
        await env.wait_cycles(2)
        end = read_counters(dut)
        counters = {name: end[name] - start[name] for name in end}
        await env.drain(limit=40000)
        ideal = n / (n + 16)
        packed = counters["data_slots"] / max(counters["data_slots"] + counters["header_slots"] + counters["stalls"], 1)
        print(f"FIGURE pack_efficiency_n{n} {packed:.4f} target {ideal - TOLERANCE:.4f}", flush=True)
        if packed < ideal - TOLERANCE:
            failures.append(f"n={n}: packed efficiency {packed:.4f} below {ideal - TOLERANCE:.4f}")
        if counters["stalls"]:
            failures.append(f"n={n}: {counters['stalls']} idle or empty slots inside data packets")
        fill = counters["data_slots"] / max(4 * counters["cycles"], 1)
        if n not in SATURATING:
            dut._log.info(f"n={n}: link data fill {fill:.4f} (not a target at this size)")
        else:
            print(f"FIGURE link_data_fill_n{n} {fill:.4f} target {ideal - TOLERANCE:.4f}", flush=True)
            if fill < ideal - TOLERANCE:
                failures.append(f"n={n}: link data fill {fill:.4f} below {ideal - TOLERANCE:.4f}")
        dut._log.info(f"n={n}: {counters}")
    assert not failures, "; ".join(failures)
