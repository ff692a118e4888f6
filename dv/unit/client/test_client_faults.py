"""Directed client tests of corner cases that the random tests are unlikely to reach."""

import os

import cocotb

from client_env import ClientEnv, TestbenchError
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
