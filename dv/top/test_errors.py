"""Flit CRC errors: every packet arrives once and in order."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env import (INJECT_INDEX, INJECT_OFF, INJECT_PREDICATE, INJECT_RATE, PRED_DATA_HEADER, PRED_IDLE,
                 PRED_INIT, PRED_SEQUENCED, PRED_THREE_OR_RATE, Loopback, scale)
from dv.model import defs, error_logs
from test_reads import random_read

TIMEOUT_US = 3000


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_crc_errors(dut):
    """Random corrupted flits in both directions under mixed reads and writes."""
    env = Loopback(dut, transmit_logs=True)
    await env.start()
    env.inject("to_host", INJECT_RATE, rate=600, seed=env.seed * 7 + 1)
    env.inject("to_device", INJECT_RATE, rate=600, seed=env.seed * 7 + 2)
    lines = env.cpu_lines(32, base=0x800)
    env.home.start_cpus(lines, operations=int(60 * scale()), store_lines=lines[:8], think=40)
    rng = env.rng
    for _ in range(int(300 * scale())):
        random_read(env, rng, lines)
        if rng.random() < 0.15:
            line = rng.choice(lines[8:])
            env.write((line << defs.LINE_SHIFT) + rng.randrange(96), bytes(rng.getrandbits(8) for _ in range(16)))
        if rng.random() < 0.3:
            await env.wait_cycles(rng.randint(1, 6))

    # A lost idle flit needs no replay, so a lane whose random errors all hit idle flits
    # also corrupts one sequenced flit.
    for direction in ("to_host", "to_device"):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(getattr(dut, f"{direction}_sequenced_corrupted_count").value):
            continue
        done = int(getattr(dut, f"{direction}_corrupted_count").value) + 1
        await RisingEdge(dut.clk)
        env.inject(direction, INJECT_PREDICATE, predicate=PRED_SEQUENCED, limit=done, bit=rng.randrange(608))
        for _ in range(8):
            random_read(env, rng, lines)
        await corrupt_until(env, direction, done)
        env.inject(direction, INJECT_RATE, rate=600)

    await env.drain(limit=40000)
    env.inject("to_host", 0)
    env.inject("to_device", 0)
    to_host = int(dut.to_host_corrupted_count.value)
    to_device = int(dut.to_device_corrupted_count.value)
    sequenced = {direction: int(getattr(dut, f"{direction}_sequenced_corrupted_count").value)
                 for direction in ("to_host", "to_device")}
    dut._log.info(f"corrupted flits: to host {to_host}, to device {to_device}, sequenced {sequenced}; replays "
                  f"{env.tx_logs['to_host'].resends} and {env.tx_logs['to_device'].resends} flits resent; {env.summary()}")
    assert to_host > 0 and to_device > 0, "no flit was corrupted"
    assert all(sequenced.values()), f"no sequenced flit was corrupted in a direction: {sequenced}"
    if env.tx_logs["to_host"].resends:
        env.coverage.event("replay_to_host")
    if env.tx_logs["to_device"].resends:
        env.coverage.event("replay_to_device")
    env.coverage.event("crc_error_to_host")
    env.coverage.event("crc_error_to_device")
    assert env.tx_logs["to_host"].resends > 0 and env.tx_logs["to_device"].resends > 0, "no replay happened"
    await env.check_flit_delivery()
    env.check_link_quiet()
    await env.check_crc_counters()
    env.finish("random_crc_errors")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_on_three_packet_flit(dut):
    """A corrupted device-bound flit that carries sectors of three responses."""
    env = Loopback(dut, transmit_logs=True)
    await env.start()
    env.inject("to_device", INJECT_PREDICATE, predicate=PRED_THREE_OR_RATE, rate=400, limit=40, bit=200)
    lines = env.cpu_lines(64, base=0xA00)
    rng = env.rng
    # fill the client cache first, so that the measured answers are hits and leave back to back
    for line in lines:
        env.read(line << defs.LINE_SHIFT, 2, 6)
    await env.drain()
    env.inject("to_device", INJECT_PREDICATE, predicate=PRED_THREE_OR_RATE, rate=400, limit=40, bit=200)
    for _ in range(int(800 * scale())):
        line = rng.choice(lines)
        if rng.random() < 0.7:
            env.read((line << defs.LINE_SHIFT) + 64 * rng.randrange(2), 1, 6)
        else:
            env.read((line << defs.LINE_SHIFT) + 16 * rng.randrange(8), 1, 4)
    await env.drain(limit=40000)
    hits = int(dut.to_device_three_packet_count.value)
    dut._log.info(f"three-packet flits corrupted: {hits}; {env.summary()}")
    assert hits > 0, "no device-bound flit carried data of three packets"
    env.coverage.event("crc_error_three_packets")
    env.inject("to_device", INJECT_OFF)
    await env.check_flit_delivery()
    env.check_link_quiet()
    await env.check_crc_counters()
    env.finish("error_on_three_packet_flit")


async def background_traffic(env, lines, running):
    rng = env.rng
    while running["on"]:
        random_read(env, rng, lines)
        if rng.random() < 0.2:
            line = rng.choice(lines[8:])
            env.write((line << defs.LINE_SHIFT) + rng.randrange(96), bytes(rng.getrandbits(8) for _ in range(16)))
        await env.wait_cycles(rng.randint(1, running["gap"]))


async def corrupt_until(env, direction, count, limit=3000):
    """Wait until the lane has corrupted `count` flits in all, then switch it off."""
    counter = getattr(env.dut, f"{direction}_corrupted_count")
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if int(counter.value) >= count:
            await RisingEdge(env.dut.clk)
            env.inject(direction, INJECT_OFF)
            return
    raise AssertionError(f"{direction}: {count} corrupted flits not reached in {limit} cycles")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def crc_errors_on_chosen_flits(dut):
    """One bit flipped in chosen flits: by index, then idle, data-header and sequenced flits, each direction.

    The lanes run at the PHY delay limits, 24 cycles towards the host and none towards the device.
    """
    env = Loopback(dut, transmit_logs=True, to_host_delay=defs.PHY_MAX_DELAY, to_device_delay=0)
    await env.start()
    lines = env.cpu_lines(32, base=0xB00)
    env.home.start_cpus(lines, operations=int(60 * scale()), store_lines=lines[:8], think=40)
    running = {"on": True, "gap": 4}
    cocotb.start_soon(background_traffic(env, lines, running))
    rng = env.rng
    for direction in ("to_host", "to_device"):
        counter = getattr(dut, f"{direction}_corrupted_count")
        for bit in (rng.randrange(512), 512 + rng.randrange(64), 576 + rng.randrange(32)):
            await ReadOnly()
            index = env.lane_flits[direction] + rng.randint(8, 40)
            done = int(counter.value) + 1
            await RisingEdge(dut.clk)
            env.inject(direction, INJECT_INDEX, index=index, bit=bit)
            await corrupt_until(env, direction, done)
            await env.wait_cycles(rng.randint(20, 300))
        for predicate, gap, count in ((PRED_DATA_HEADER, 4, 3), (PRED_SEQUENCED, 4, 3), (PRED_IDLE, 40, 2)):
            running["gap"] = gap
            await ReadOnly()
            done = int(counter.value) + count
            await RisingEdge(dut.clk)
            env.inject(direction, INJECT_PREDICATE, predicate=predicate, limit=done, bit=rng.randrange(608))
            await corrupt_until(env, direction, done)
            await env.wait_cycles(rng.randint(20, 300))
    running["on"] = False
    await env.drain(limit=40000)
    dut._log.info(f"replays {env.tx_logs['to_host'].resends} and {env.tx_logs['to_device'].resends} flits resent; "
                  f"{env.summary()}")
    assert env.receivers["to_host"].crc_errors >= 8 and env.receivers["to_device"].crc_errors >= 8
    assert env.tx_logs["to_host"].resends > 0 and env.tx_logs["to_device"].resends > 0, "no replay happened"
    await env.check_flit_delivery()
    env.check_link_quiet()
    await env.check_crc_counters()
    env.finish("crc_errors_on_chosen_flits")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def crc_errors_on_init_flits(dut):
    """A device reset in traffic, with three INIT flits corrupted in each direction during bring-up."""
    env = Loopback(dut, transmit_logs=True)
    await env.start()
    lines = env.cpu_lines(16, base=0xB80)
    running = {"on": True, "gap": 4}
    cocotb.start_soon(background_traffic(env, lines, running))
    await env.wait_cycles(200)
    running["on"] = False
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 0
    env.gpu.device_reset()
    env.gpu.link_disrupted()
    for direction in ("to_host", "to_device"):
        done = int(getattr(dut, f"{direction}_corrupted_count").value) + 3
        env.inject(direction, INJECT_PREDICATE, predicate=PRED_INIT, limit=done, bit=env.rng.randrange(608))
    await env.wait_cycles(12)
    await FallingEdge(dut.clk)
    dut.dev_rst_n.value = 1
    await env.wait_link_up()
    corrupted = {direction: int(getattr(dut, f"{direction}_corrupted_count").value)
                 for direction in ("to_host", "to_device")}
    env.inject("to_host", INJECT_OFF)
    env.inject("to_device", INJECT_OFF)
    await env.drain(limit=40000)
    before = env.failed_reads()
    for _ in range(int(80 * scale())):
        random_read(env, env.rng, lines)
    await env.drain()
    dut._log.info(f"corrupted flits {corrupted}; {env.summary()}")
    assert all(count >= 3 for count in corrupted.values()), f"too few INIT flits corrupted: {corrupted}"
    assert env.failed_reads() == before, "SLVERR after the link came back up"
    await env.check_flit_delivery()
    env.check_link_quiet()
    env.finish("crc_errors_on_init_flits")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def link_error_logs(dut):
    """One corrupted flit in each direction logs the sequence number its receiver expected, and three
    more only add to COUNT, in each agent's link log."""
    env = Loopback(dut, transmit_logs=True)
    await env.start()
    lines = env.cpu_lines(32, base=0xC00)
    running = {"on": True, "gap": 4}
    cocotb.start_soon(background_traffic(env, lines, running))
    rng = env.rng
    for direction, apb in (("to_device", env.dev_apb), ("to_host", env.host_apb)):
        await error_logs.check_empty(apb, error_logs.LINK, f"{direction} receiver after bring-up")
        receiver = env.receivers[direction]
        receiver.first_error_expected = None
        counter = getattr(dut, f"{direction}_corrupted_count")
        await ReadOnly()
        done = int(counter.value) + 1
        index = env.lane_flits[direction] + rng.randint(8, 40)
        await RisingEdge(dut.clk)
        env.inject(direction, INJECT_INDEX, index=index, bit=rng.randrange(512))
        await corrupt_until(env, direction, done)
        await env.wait_cycles(200)
        expected = receiver.first_error_expected
        assert expected is not None, f"{direction}: the receiver model saw no bad flit"
        await error_logs.check_log(apb, error_logs.LINK, defs.ERR_LINK, expected, 0, f"{direction}, one bad flit")
        await ReadOnly()
        done = int(counter.value) + 3
        await RisingEdge(dut.clk)
        env.inject(direction, INJECT_PREDICATE, predicate=PRED_SEQUENCED, limit=done, bit=rng.randrange(512))
        await corrupt_until(env, direction, done)
        await env.wait_cycles(300)
        await error_logs.check_log(apb, error_logs.LINK, defs.ERR_LINK, expected, 3, f"{direction}, four bad flits")
        await error_logs.clear_log(apb, error_logs.LINK)
        await error_logs.check_empty(apb, error_logs.LINK, f"{direction} receiver after the write to CODE")
    running["on"] = False
    await env.drain(limit=40000)
    await env.check_flit_delivery()
    env.check_link_quiet()
    env.finish("link_error_logs")
