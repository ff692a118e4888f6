"""Target (c), the client's share, and request rates into one line or one set."""

import os
from pathlib import Path

import cocotb

import client_cover
from client_env import ClientEnv, TestbenchError, value_of

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
HIT_LATENCY_TARGET = 5
SNOOP_COST_TARGET = 15
SNOOP_INTERVAL = 8
BASE = 0x3000
LINES = [BASE + index for index in range(32)]
WINDOW_SKIP = 100
WINDOW = 1000


def figure(dut, name, value, target):
    line = f"FIGURE {name} {value} target {target}"
    dut._log.info(line)
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    with open(folder / "figures.txt", "a") as handle:
        handle.write(line + "\n")


async def prefill(env):
    for line in LINES:
        env.read(line, 0xFF)
    await env.drain()


async def hit_stream(env, snoops, round_robin=False):
    """Single-sector hits offered every cycle; returns answers per cycle in the measured window."""
    answers = []
    env.hooks.append(lambda e: answers.append(e.cycle) if e.board.answered_reads > len(answers) + base else None)
    base = env.board.answered_reads
    rng = env.rng
    probing = True

    def prober():
        while probing:
            env.home.probe(rng.choice(LINES), False)
            yield SNOOP_INTERVAL

    if snoops:
        env.sched.spawn(prober())
    total = WINDOW_SKIP * 2 + WINDOW
    sent = 0
    while sent < total:
        while sent < total and env.link_outstanding() < 64:
            line = LINES[sent % len(LINES)] if round_robin else rng.choice(LINES)
            env.read(line, 1 << rng.randrange(8), hit_candidate=True)
            sent += 1
        await env.cycles(1)
    probing = False
    await env.drain()
    env.hooks.pop()
    first = answers[WINDOW_SKIP]
    last = answers[WINDOW_SKIP + WINDOW]
    return WINDOW / (last - first)


@cocotb.test()
async def hit_latency(dut):
    """Cycles from a ReadSectors transfer to ReadData valid, for hits into an idle client."""
    env = ClientEnv(dut, SEED, extra_sector_rate=0.0)
    await env.start()
    await prefill(env)
    env.board.latencies.clear()
    for index in range(24):
        env.read(LINES[index % len(LINES)], 1 << (index % 8), hit_candidate=True)
        await env.drain()
        await env.cycles(4)
    worst = max(latency for _, latency in env.board.latencies)
    figure(dut, "client_hit_latency", worst, HIT_LATENCY_TARGET)
    client_cover.export("hit_latency")
    if worst > HIT_LATENCY_TARGET:
        raise TestbenchError(f"hit latency {worst} cycles, target {HIT_LATENCY_TARGET}")


@cocotb.test()
async def snoop_hit_cost(dut):
    """Hit throughput with a SnpShared every 8 cycles, against none."""
    env = ClientEnv(dut, SEED + 1, extra_sector_rate=0.0)
    await env.start()
    await prefill(env)
    spread = await hit_stream(env, snoops=False, round_robin=True)
    spread_snooped = await hit_stream(env, snoops=True, round_robin=True)
    dut._log.info(f"hits per cycle over the lines in turn: {spread:.3f} without snoops, {spread_snooped:.3f} with")
    quiet = await hit_stream(env, snoops=False)
    before = env.home.stats["snoops"]
    snooped = await hit_stream(env, snoops=True)
    snoops = env.home.stats["snoops"] - before
    peak_cost = round(100.0 * (spread - spread_snooped) / spread, 1)
    random_cost = round(100.0 * (quiet - snooped) / quiet, 1)
    dut._log.info(f"hits per cycle over random lines: {quiet:.3f} without snoops, {snooped:.3f} with {snoops} snoops")
    # Hits in turn over the lines run at the full lookup rate, so they give the cost; random lines
    # meet in a set now and then, and those stalls hide part of it.
    figure(dut, "snoop_hit_cost_percent", peak_cost, SNOOP_COST_TARGET)
    figure(dut, "snoop_hit_cost_random_lines_percent", random_cost, SNOOP_COST_TARGET)
    figure(dut, "client_hit_rate_per_cycle", round(spread, 3), 1)
    client_cover.export("snoop_hit_cost")
    if snoops < (WINDOW // SNOOP_INTERVAL):
        raise TestbenchError(f"only {snoops} snoops reached the client during the stream")
    for name, cost in (("in turn", peak_cost), ("random", random_cost)):
        if cost > SNOOP_COST_TARGET:
            raise TestbenchError(f"snoops cost {cost}% of hit throughput ({name} lines), target {SNOOP_COST_TARGET}%")


SEQUENTIAL_LINES = 48
SEQUENTIAL_STALL_LIMIT = 8


@cocotb.test()
async def sequential_sector_misses(dut):
    """16-byte reads walking through lines that miss, one ReadSectors offered every cycle.

    Reads of one line meet in a set, so each waits two cycles for the one
    before it to leave stages 1 and 2. Miss entries stay free throughout, so
    with one lookup a cycle no other stall should be longer than a few
    cycles of re-issued parked reads.
    """
    env = ClientEnv(dut, SEED + 2, extra_sector_rate=0.0)
    await env.start()
    stalls = []
    state = {"start": None}

    def watch(env):
        if not value_of(dut.s_req_valid):
            state["start"] = None
            return
        if state["start"] is None:
            state["start"] = env.cycle
        if value_of(dut.s_req_ready):
            stalls.append(env.cycle - state["start"])
            state["start"] = None

    env.hooks.append(watch)
    reads = [(BASE + 0x800 + index // 8, 1 << (index % 8)) for index in range(8 * SEQUENTIAL_LINES)]
    first = env.cycle
    while reads:
        while reads and env.link_outstanding() < 128:
            line, mask = reads.pop(0)
            env.read(line, mask)
        await env.cycles(1)
    accepted = env.cycle - first
    await env.drain()
    env.hooks.pop()
    longest = max(stalls)
    long_stalls = sum(1 for stall in stalls if stall > SEQUENTIAL_STALL_LIMIT)
    dut._log.info(f"{len(stalls)} sequential 16-byte reads taken in {accepted} cycles, longest REQ stall "
                  f"{longest} cycles, {long_stalls} stalls over {SEQUENTIAL_STALL_LIMIT}")
    if longest > SEQUENTIAL_STALL_LIMIT:
        raise TestbenchError(f"the REQ stream stalled {longest} cycles with miss entries free, "
                             f"limit {SEQUENTIAL_STALL_LIMIT}")


PARK_HOME_DELAY = 300
PARK_SET_STRIDE = 64
PARK_MISSES = 12
PARK_HIT_TARGET = 12


@cocotb.test()
async def parked_reads_hold_no_hit(dut):
    """Reads of one set parked behind a slow home leave a hit of another set at its latency.

    Twelve misses of one set at a 300-cycle home take the set's eight ways,
    and the other four wait for a way. They park in miss entries of their own,
    so a hit of another set offered behind them meets target (c): at most 12
    cycles from its request to its first data. Before, they filled the
    four-entry retry queue and every ReadSectors waited for a miss to retire.
    """
    env = ClientEnv(dut, SEED + 3, ddr_latency=PARK_HOME_DELAY, extra_sector_rate=0.0)
    await env.start()
    miss_base = BASE + 0x1000
    hit_line = miss_base + 1
    env.read(hit_line, 0xFF)
    await env.drain()
    for index in range(PARK_MISSES):
        env.read(miss_base + PARK_SET_STRIDE * index, 0x01)
    await env.cycles(60)
    parked = bin(int(dut.u_client.u_mshr.parked_reg.value)).count("1")
    if parked < PARK_MISSES - 8:
        raise TestbenchError(f"only {parked} reads parked; the probe needs the set's ways all taken")

    tag = env.read(hit_line, 0x10, hit_candidate=True)
    times = {}

    def watch(env):
        if value_of(dut.s_req_valid) and (value_of(dut.s_req_header) >> 16) & 0xFFF == tag:
            times.setdefault("offered", env.cycle)
        if value_of(dut.m_dat_valid) and (value_of(dut.m_dat_header) >> 16) & 0xFFF == tag:
            times.setdefault("data", env.cycle)

    env.hooks.append(watch)
    await env.wait_for(lambda: "data" in times, 2000, "the hit's first data")
    env.hooks.pop()
    latency = times["data"] - times["offered"]
    figure(dut, "hit_latency_with_parked_reads", latency, PARK_HIT_TARGET)
    await env.drain()
    dut._log.info(f"{parked} reads parked; the hit of another set took {latency} cycles; {env.summary()}")
    client_cover.export("parked_reads_hold_no_hit")
    if latency > PARK_HIT_TARGET:
        raise TestbenchError(f"a hit behind parked reads took {latency} cycles, target {PARK_HIT_TARGET}")


SET_STRIDE = 64
OWNED_LINES = [BASE + 0x2000 + index for index in range(64)]
ONE_SET_LINES = [BASE + 0x2000 + SET_STRIDE * index for index in range(8)]
STREAM = 1200
STREAM_SKIP = 100
FULL_RATE = 0.95
REWRITE_RATE = 0.48


async def own_lines(env, lines):
    for line in lines:
        env.write(line, {offset: env.rng.getrandbits(8) for offset in range(128)})
    await env.drain()


async def request_stream(env, request, count=STREAM):
    """Offers `count` requests as fast as the client takes them; returns answers per cycle."""
    board = env.board
    answers = []
    base = board.answered_reads + board.answered_writes

    def watch(env):
        while board.answered_reads + board.answered_writes - base > len(answers):
            answers.append(env.cycle)

    env.hooks.append(watch)
    sent = 0
    while sent < count:
        while sent < count and len(env.link.req_queue) < 4 and len(env.link.wrt_queue) < 4:
            request(sent)
            sent += 1
        await env.cycles(1)
    await env.drain()
    env.hooks.pop()
    measured = answers[STREAM_SKIP:count - STREAM_SKIP]
    return (len(measured) - 1) / (measured[-1] - measured[0])


def sector_write(env, line, sector, length=16, offset=0):
    return env.write(line, {16 * sector + offset + index: env.rng.getrandbits(8) for index in range(length)})


async def measure_streams(env, lines):
    """Read hits, whole-sector writes, rewrites of part of one sector and partial writes of the sectors
    in turn, over `lines` in turn."""
    rng = env.rng
    rates = {}
    rates["read_hits"] = await request_stream(
        env, lambda index: env.read(lines[index % len(lines)], 1 << rng.randrange(8), hit_candidate=True))
    rates["whole_sector_writes"] = await request_stream(
        env, lambda index: sector_write(env, lines[index % len(lines)], rng.randrange(8)))
    rates["sector_rewrites"] = await request_stream(
        env, lambda index: sector_write(env, lines[index % len(lines)], 3, length=4, offset=4 * (index % 4)))
    rates["partial_sectors_in_turn"] = await request_stream(
        env, lambda index: sector_write(env, lines[index % len(lines)], index % 8, length=8))
    return rates


def check_rates(dut, where, rates):
    targets = {"read_hits": FULL_RATE, "whole_sector_writes": FULL_RATE, "sector_rewrites": REWRITE_RATE,
               "partial_sectors_in_turn": FULL_RATE}
    for name, rate in rates.items():
        figure(dut, f"{where}_{name}_per_cycle", round(rate, 3), targets[name])
    low = [f"{name} {rate:.3f} (target {targets[name]})" for name, rate in rates.items() if rate < targets[name]]
    if low:
        raise TestbenchError(f"requests to {where.replace('_', ' ')} too slow: " + ", ".join(low))


@cocotb.test()
async def one_line_rates(dut):
    """Read hits and single-sector writes into one owned line, offered faster than the client takes them.

    The client does one lookup a cycle, so read hits and writes into owned
    lines run at one a cycle, and writes that rewrite part of one sector at
    one every two, because each reads and writes the same single-port bank.
    """
    env = ClientEnv(dut, SEED + 4, extra_sector_rate=0.0)
    await env.start()
    await own_lines(env, OWNED_LINES)
    rates = await measure_streams(env, OWNED_LINES[:1])
    client_cover.export("one_line_rates")
    check_rates(dut, "one_line", rates)


@cocotb.test()
async def one_set_rates(dut):
    """The same streams over the eight lines of one set in turn."""
    env = ClientEnv(dut, SEED + 5, extra_sector_rate=0.0)
    await env.start()
    await own_lines(env, ONE_SET_LINES)
    rates = await measure_streams(env, ONE_SET_LINES)
    client_cover.export("one_set_rates")
    check_rates(dut, "one_set", rates)
