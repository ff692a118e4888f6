"""Proxy faults found at link down, kept apart because a checker stops the run."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from proxy_env import ProxyEnv, TestbenchError

DEVICE_BASE = 0x10_0000


async def watch_write_cut_at_link_down(env, cycles):
    """Note the cycles in which the link goes down between the two beats of a MemWrite."""
    send = env.dut.u_host.u_proxy.u_send
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if int(send.link_down.value) and int(send.out_valid_reg.value) and int(send.out_second_reg.value):
            cycles.append(env.cycle)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def write_cut_at_link_down(dut):
    """The device is reset so that the host's link goes down after the first beat of a full-line MemWrite has
    been taken and before the second. The MemWrite is sent again after bring-up, retires, and GPU memory holds
    its data. The MemWr is issued a cycle later after each reset until the cut happens."""
    env = ProxyEnv(dut)
    await env.start(2)
    await env.wait_for(lambda: env.device.flush_done == 1, 8000, "DeviceFlushDone after power-on")
    cuts = []
    cocotb.start_soon(watch_write_cut_at_link_down(env, cuts))

    for offset in range(24):
        line = DEVICE_BASE + 0xC40 + offset
        before = env.device.flush_done
        env.reset_device(8)
        await env.cycles(offset)
        write = env.write(line)
        await env.wait_for(lambda: env.device.flush_done == before + 1, 8000, "DeviceFlushDone after the reset")
        await env.settle()
        if write.retired < 0:
            raise TestbenchError(f"the MemWr of line {line:#x} never retired")
        if env.device.read(line) != write.data:
            raise TestbenchError(f"GPU memory does not hold the MemWr of line {line:#x}")
        if cuts:
            break
    if not cuts:
        raise TestbenchError("case not reached: the link never went down between the beats of a MemWrite")
    dut._log.info(f"MemWrite cut at link down, issued {offset} cycles after the reset")
    env.finish("write_cut_at_link_down")



async def watch_offers_at_link_down(env, seen):
    """Note the transmit channels whose proxy offer waited on the packer in the cycle before the link went down."""
    send = env.dut.u_host.u_proxy.u_send
    waiting = set()
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if int(send.link_down.value):
            seen.update(waiting)
        waiting = {name for name in ("req", "wrt")
                   if int(getattr(send, f"m_{name}_valid").value) and not int(getattr(send, f"m_{name}_ready").value)}


@cocotb.test(timeout_time=900, timeout_unit="us")
async def write_waiting_at_link_down(dut):
    """Full-line MemWr, with MemRd between them, go to the device faster than flits carry them, so MemWrite beats
    wait on the packer's full WRT queue. The device is reset a little later in the stream each round until the link
    has gone down while a MemWrite beat waited. The beat stays offered, every request is answered after bring-up,
    and GPU memory holds every write."""
    env = ProxyEnv(dut)
    await env.start(2)
    await env.wait_for(lambda: env.device.flush_done == 1, 8000, "DeviceFlushDone after power-on")
    seen = set()
    cocotb.start_soon(watch_offers_at_link_down(env, seen))

    for offset in range(32):
        base = DEVICE_BASE + 0x2000 + 0x100 * offset
        before = env.device.flush_done
        issued = []
        for index in range(40):
            issued.append(env.write(base + index))
            issued.append(env.read(base + 0x80 + index))
        await env.cycles(20 + 2 * offset)
        env.reset_device(8)
        await env.wait_for(lambda: env.device.flush_done == before + 1, 8000, "DeviceFlushDone after the reset")
        await env.settle()
        for record in issued:
            if record.kind == "wr" and record.retired < 0:
                raise TestbenchError(f"the MemWr of line {record.line:#x} never retired")
            if record.kind == "wr" and env.device.read(record.line) != record.data:
                raise TestbenchError(f"GPU memory does not hold the MemWr of line {record.line:#x}")
            if record.kind == "rd" and record.answered < 0:
                raise TestbenchError(f"the MemRd of line {record.line:#x} has no answer")
        if "wrt" in seen:
            break
    if "wrt" not in seen:
        raise TestbenchError("case not reached: no MemWrite beat waited on the packer when the link went down")
    dut._log.info(f"MemWrite waiting at link down, reset {20 + 2 * offset} cycles into the stream, "
                  f"MemRead waiting too: {'req' in seen}")
    env.finish("write_waiting_at_link_down")
