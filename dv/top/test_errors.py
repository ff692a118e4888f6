"""Flit CRC errors: every packet arrives once and in order."""

import cocotb

from env import INJECT_PREDICATE, INJECT_RATE, PRED_THREE_OR_RATE, Loopback, scale
from dv.model import defs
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
    await env.drain(limit=40000)
    env.inject("to_host", 0)
    env.inject("to_device", 0)
    to_host = int(dut.to_host_corrupted_count.value)
    to_device = int(dut.to_device_corrupted_count.value)
    dut._log.info(f"corrupted flits: to host {to_host}, to device {to_device}; replays "
                  f"{env.tx_logs['to_host'].resends} and {env.tx_logs['to_device'].resends} flits resent; {env.summary()}")
    assert to_host > 0 and to_device > 0, "no flit was corrupted"
    if env.tx_logs["to_host"].resends:
        env.coverage.event("replay_to_host")
    if env.tx_logs["to_device"].resends:
        env.coverage.event("replay_to_device")
    env.coverage.event("crc_error_to_host")
    env.coverage.event("crc_error_to_device")
    assert env.tx_logs["to_host"].resends > 0 and env.tx_logs["to_device"].resends > 0, "no replay happened"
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
    env.finish("error_on_three_packet_flit")
