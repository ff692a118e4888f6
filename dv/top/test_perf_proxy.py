"""CPU reads of GPU memory at a GDDR latency of 100 cycles: the host-bound DAT channel's load."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from env import Loopback, scale
from dv.model import defs

TIMEOUT_US = 3000
GDDR_LATENCY = 100
TARGET_DAT_BUSY = 0.80
KIND_BASE = 512 + 8


class DatMeter:
    """Counts the slots of DAT packets in the device's transmitted flits, and MemReadData headers."""

    def __init__(self, dut):
        self.dut = dut
        self.enabled = False
        self.cycles = 0
        self.dat_slots = 0
        self.headers = 0
        self.in_dat_packet = False
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.device_tx_valid.value):
                continue
            flit = int(dut.device_tx_flit.value)
            if flit >> (512 + 40) & 1:
                continue
            for slot in range(defs.SLOTS):
                kind = (flit >> (KIND_BASE + 3 * slot)) & 7
                if kind == defs.KIND_DAT:
                    self.in_dat_packet = True
                    opcode = (flit >> (128 * slot)) & 0x1F
                    self.headers += int(opcode == defs.OP_MEM_READ_DATA)
                elif kind in defs.HEADER_KINDS:
                    self.in_dat_packet = False
                if self.enabled and (kind == defs.KIND_DAT or (kind == defs.KIND_DATA and self.in_dat_packet)):
                    self.dat_slots += 1
            if self.enabled:
                self.cycles += 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cpu_reads_of_gpu_memory(dut):
    """A stream of full-line CPU reads of distinct GPU-memory lines, GDDR answering in 100 cycles."""
    env = Loopback(dut, link_monitor=False, backpressure=0, fabric_hold=0.0, gddr_latency=GDDR_LATENCY)
    await env.start()
    env.gddr.jitter = 0
    env.gddr.ready_rate = 1.0
    env.gddr.valid_rate = 1.0
    meter = DatMeter(dut)
    count = int(1200 * scale())
    lines = env.gpu_lines(count, base=0x10000)
    cpus = [cpu.name for cpu in env.home.cpus]
    done = [env.home.request(cpus[i % 4], defs.FAB_RD_SHARED, line, defs.FULL_MASK) for i, line in enumerate(lines)]
    await env.wait_until(lambda: meter.headers >= 150, 40000, "150 MemReadData")
    meter.enabled = True
    first = meter.headers
    await env.wait_until(lambda: meter.headers >= count - 150, 80000, f"{count - 150} MemReadData")
    meter.enabled = False
    last = meter.headers
    await env.wait_until(lambda: all(event.fired for event in done), 40000, "every CPU read")
    busy = meter.dat_slots / max(4 * meter.cycles, 1)
    lines_per_cycle = (last - first) / max(meter.cycles, 1)
    dut._log.info(f"{meter.cycles} cycles, {meter.dat_slots} DAT slots, {lines_per_cycle:.3f} lines a cycle; "
                  f"{env.summary()}")
    print(f"FIGURE host_bound_dat_busy {busy:.3f} target {TARGET_DAT_BUSY:.2f}", flush=True)
    print(f"FIGURE cpu_gpu_memory_lines_per_cycle {lines_per_cycle:.3f} target none", flush=True)
    loads = env.home.stats["device_cpu_fills"]
    assert loads == count, f"{loads} CPU fills for {count} reads"
    assert busy >= TARGET_DAT_BUSY, f"host-bound DAT channel busy {busy:.3f}, target {TARGET_DAT_BUSY}"
