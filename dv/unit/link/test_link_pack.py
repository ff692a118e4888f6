"""Packed data efficiency of the link port, and full rate at the largest PHY delay."""

import os
from pathlib import Path

import cocotb

import link_cover
from link_env import FEATURE_SEQUENCED, MODE_PREDICATE, LinkEnv, TestbenchError, queue_answer_stream
from link_model import (CHANNELS, DAT, KIND_EMPTY, KIND_OF_CHANNEL, REQ, SLOTS, WRT, efficiency_target,
                        three_responses)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
PACKETS = 240
TOLERANCE = 0.01


def figures_file():
    results = os.environ.get("COCOTB_RESULTS_FILE")
    return (Path(results).parent if results else Path(".")) / "figures.txt"


def measure_span(monitor, packets, channels):
    """Flits from the first header of the stream to its last data slot, counted at the PHY.

    Only the stream crosses the lane while it is measured, so the span runs
    from the first flit with a slot to the last. Returns (flits, flits before
    the last one that are idle or have an empty slot).
    """
    header_kinds = {KIND_OF_CHANNEL[channel] for channel in channels}
    busy = [(cycle, flit) for cycle, flit in monitor.first_log
            if any(flit.kind(i) != KIND_EMPTY for i in range(SLOTS))]
    headers = sum(1 for _, flit in busy for i in range(SLOTS) if flit.kind(i) in header_kinds)
    if headers != packets:
        raise TestbenchError(f"{headers} stream headers crossed the link, {packets} sent")
    start_cycle = busy[0][0]
    end_cycle = busy[-1][0]
    sequenced = dict(busy)
    gaps = 0
    for cycle in range(start_cycle, end_cycle):
        flit = sequenced.get(cycle)
        if flit is None or any(flit.kind(i) == KIND_EMPTY for i in range(SLOTS)):
            gaps += 1
    return end_cycle - start_cycle + 1, gaps


async def stream(env, requested_bytes, channels, packets):
    """Queue the stream at port A and wait for its delivery."""
    env.lanes["ab"].monitor.first_log.clear()
    sent = [env.send_random("a", channels[index % len(channels)], sectors=requested_bytes // 16, partial=False)
            for index in range(packets)]
    await env.drain()
    # empty slots only count against the packer where every source kept its beats back to back
    paused = sum(1 for packet in sent if packet.paused)
    if paused:
        raise TestbenchError(f"{paused} stream packets had a source pause, so the packing was not measured")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def pack_efficiency(dut):
    """Streams of n-byte data packets with every credit available; the link must pack them densely.

    One data channel takes one beat per cycle, which holds fewer than four
    slots for n below 48, so the stream alternates over both data channels
    to keep a packet waiting at the packer in every cycle.
    """
    env = LinkEnv(dut, SEED)
    await env.start(delay_ab=0, delay_ba=0)
    monitor = env.lanes["ab"].monitor
    lines = []
    failures = []
    for requested in range(16, 129, 16):
        await stream(env, requested, [DAT, WRT], PACKETS)
        flits, gaps = measure_span(monitor, PACKETS, [DAT, WRT])
        value = PACKETS * requested / (flits * 64)
        target = efficiency_target(requested)
        line = f"FIGURE pack_efficiency_{requested} {value:.4f} target {target:.4f}"
        print(line, flush=True)
        dut._log.info(f"{line} ({flits} flits, {gaps} with an empty slot before the last)")
        lines.append(line)
        if abs(value - target) > TOLERANCE:
            failures.append(f"n={requested}: efficiency {value:.4f}, target {target:.4f}")
        if gaps:
            failures.append(f"n={requested}: {gaps} flits with an empty slot while data waited")
    figures_file().write_text("\n".join(lines) + "\n")
    env.assert_credits_balanced()
    link_cover.export("pack_efficiency")
    if failures:
        raise TestbenchError("; ".join(failures))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_rate_at_max_delay(dut):
    """Full-line DAT packets at a 24-cycle PHY delay each way: the credit loop must not starve the link."""
    env = LinkEnv(dut, SEED + 1)
    await env.start(delay_ab=24, delay_ba=24)
    monitor = env.lanes["ab"].monitor
    await stream(env, 128, [DAT], 300)
    flits, gaps = measure_span(monitor, 300, [DAT])
    value = 300 * 128 / (flits * 64)
    dut._log.info(f"DAT alone at delay 24: efficiency {value:.4f} over {flits} flits, {gaps} with an empty slot")
    env.assert_credits_balanced()
    link_cover.export("full_rate_at_max_delay")
    if gaps:
        raise TestbenchError(f"{gaps} of {flits} flits had an empty slot while DAT packets waited with a "
                             f"24-cycle PHY delay")


def check_dense(monitor, channel):
    """Flits of a stream of one-beat packets from one source leave no slot empty while one waits.

    The source gives at most one packet a cycle. A new flit with an empty slot
    that is followed in the next cycle by a new flit with two headers or more
    therefore left a packet waiting. The first new flit after a replay may
    have been filled before the replay began, so it is only counted.
    Returns the failures and the number of such held flits.
    """
    failures = []
    held = 0
    kind = KIND_OF_CHANNEL[channel]
    for (cycle, flit), (next_cycle, next_flit) in zip(monitor.first_log, monitor.first_log[1:]):
        if next_cycle != cycle + 1 or all(flit.kind(i) != KIND_EMPTY for i in range(SLOTS)):
            continue
        headers = sum(1 for i in range(SLOTS) if next_flit.kind(i) == kind)
        if headers < 2:
            continue
        if cycle - 1 in monitor.resend_cycles:
            held += 1
            continue
        failures.append(f"cycle {cycle}: flit {flit.seq} left with an empty slot, and the next flit holds "
                        f"{headers} {CHANNELS[channel]} headers")
    return failures, held


async def backlog_by_replay(env):
    """Queue a stream at port A and lose one of its flits, so new flits stop for a replay while the source offers."""
    await env.cycles(30)
    env.inject("ab", MODE_PREDICATE, count=1, predicate=FEATURE_SEQUENCED)
    await env.drain()
    env.inject_off("ab")
    if not env.lanes["ab"].monitor.resends:
        raise TestbenchError("no replay started, so no backlog was built")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def pack_four_request_headers(dut):
    """REQ headers queued behind a replay leave four to a flit.

    One REQ source gives one header a cycle, so a backlog builds only while
    new flits stop. 200 headers never exhaust the 256 REQ credits.
    """
    env = LinkEnv(dut, SEED + 2)
    await env.start(delay_ab=12, delay_ba=12)
    monitor = env.lanes["ab"].monitor
    for _ in range(200):
        env.send_random("a", REQ)
    await backlog_by_replay(env)
    counts = [sum(1 for i in range(SLOTS) if flit.kind(i) == KIND_OF_CHANNEL[REQ]) for _, flit in monitor.first_log]
    full = counts.count(SLOTS)
    dut._log.info(f"REQ headers per new flit: {[counts.count(n) for n in range(SLOTS + 1)]} flits with 0 to 4")
    failures, held = check_dense(monitor, REQ)
    dut._log.info(f"{held} partly empty flits held across a replay while headers waited")
    if not full:
        failures.append("no flit carried four REQ headers after the replay")
    else:
        link_cover.event("four_request_headers")
    env.assert_credits_balanced()
    link_cover.export("pack_four_request_headers")
    if failures:
        raise TestbenchError("; ".join(failures[:4]))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def pack_tail_whole_head(dut):
    """A backlogged DAT source: a flit holds the tail of one answer, a whole one and the head of a third."""
    env = LinkEnv(dut, SEED + 3)
    await env.start(delay_ab=6, delay_ba=6)
    monitor = env.lanes["ab"].monitor
    queue_answer_stream(env, "a", 16)
    await env.drain()
    found = sum(1 for contents in monitor.contents_log if three_responses(contents))
    dut._log.info(f"{found} flits with the tail of one answer, a whole one and the head of a third")
    # the source offers more than a flit takes in every cycle, so an answer always waits
    flits, gaps = measure_span(monitor, 64, [DAT])
    failures = [f"{gaps} of {flits} flits had an empty slot while answers waited"] if gaps else []
    if not found:
        failures.append("no flit carried the tail of one answer, a whole one and the head of a third")
    else:
        link_cover.event("tail_whole_head")
    env.assert_credits_balanced()
    env.assert_statistics()
    link_cover.export("pack_tail_whole_head")
    if failures:
        raise TestbenchError("; ".join(failures[:4]))
