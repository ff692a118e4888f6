"""Directed client tests of corner cases that the random tests are unlikely to reach."""

import os

import cocotb

from client_env import ClientEnv, TestbenchError, value_of
from client_model import Header
from dv.model import defs

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

SET_STRIDE = 64
BASE = 0x20000


def whole_line(env):
    return {offset: env.rng.getrandbits(8) for offset in range(defs.LINE_BYTES)}


async def finish(env):
    await env.drain()
    env.dut._log.info(env.summary())


@cocotb.test()
async def write_cut_by_link_down(dut):
    """A full-line write cut after its first beat by a link down is dropped, and the next write starts clean.

    The link port empties its receive buffers at link down, so the other four
    sectors of the cut write never come. A one-beat partial write to another
    line after bring-up must write only its own bytes.
    """
    env = ClientEnv(dut, SEED)
    env.link.cut_at_link_down = True
    await env.start()
    first = BASE + 0x10
    second = BASE + 0x25
    for line in (first, second):
        env.read(line, 0xFF)
    await env.drain()

    env.link.wrt_hold_rest = True
    env.write(first, whole_line(env))
    await env.wait_for(lambda: env.link.wrt_beat == 1, 200, "first beat of the full-line write taken")
    await env.cycles(3)
    if env.link.wrt_offer is None:
        raise TestbenchError("testbench: the full-line write finished before the link down")
    env.link_drop(30)
    await env.cycles(2)
    await env.wait_for(lambda: env.link_is_up, 200, "link up again")
    env.link.wrt_hold_rest = False
    await env.cycles(20)

    env.write(second, {0: env.rng.getrandbits(8), 9: env.rng.getrandbits(8)})
    await env.drain()
    for line in (first, second):
        env.read(line, 0xFF)
    await finish(env)


@cocotb.test()
async def read_behind_snoop_after_reset(dut):
    """A miss that follows a snoop of its set right after reset is answered.

    Both wait through the state walk after reset, the snoop goes first and the
    read one cycle behind it. The read decides from the state before the snoop,
    misses and is parked, with no miss in flight whose end would wake it.
    """
    env = ClientEnv(dut, SEED + 1)
    last_snoop = {}
    parked = []

    # the snoop and the read as the client takes them, from the testbench top
    def watch_parking(env):
        if value_of(dut.s_req_valid) and value_of(dut.s_req_ready):
            line = Header.decode(value_of(dut.s_req_header)).line
            snooped_line = last_snoop.get(env.cycle - 1)
            if snooped_line is not None and (line - snooped_line) % SET_STRIDE == 0:
                parked.append(env.cycle)
        if value_of(dut.csnp_valid) and value_of(dut.csnp_ready):
            last_snoop[env.cycle] = value_of(dut.csnp_line)

    env.hooks.append(watch_parking)
    snooped = BASE + 0x1000
    read = snooped + SET_STRIDE
    env.home.probe(snooped, False)
    env.read(read, 0x0F)
    await env.start()
    await env.drain(limit=5000)
    for round_index in range(3):
        env.reset(6)
        await env.cycles(2)
        snooped += 2 * SET_STRIDE * 8 + 1
        read = snooped + SET_STRIDE
        env.home.probe(snooped, round_index % 2 == 1)
        env.read(read, 0xFF)
        await env.wait_for(lambda: env.rst_value == 1, 50, "reset release")
        await env.drain(limit=5000)
    if len(parked) < 4:
        raise TestbenchError(f"testbench: a read followed a snoop of its set in cycles {parked} only")
    dut._log.info(f"reads one cycle behind a snoop of their set in cycles {parked}")
    await finish(env)
