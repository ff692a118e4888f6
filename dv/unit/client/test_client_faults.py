"""Directed client tests of corner cases that the random tests are unlikely to reach."""

import os

import cocotb

from client_env import ClientEnv, TestbenchError, value_of
from client_model import Header
from dv.model import defs

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

SET_STRIDE = 64
BASE = 0x20000


def same_set(line, count, first=1):
    return [line + SET_STRIDE * (first + index) for index in range(count)]


def whole_line(env):
    return {offset: env.rng.getrandbits(8) for offset in range(defs.LINE_BYTES)}


async def answered(env, limit=3000):
    """Every link request answered; the home may still wait for held data."""
    await env.wait_for(lambda: env.link_outstanding() == 0, limit, "every link request answered")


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


@cocotb.test()
async def wb_ack_before_data(dut):
    """The home answers WbAck before the WriteBack data has left the client, which DAT credits hold back.

    A second dirty victim of the set takes a writeback entry while the first
    one's beats still wait. Requests do not wait for the data of the entries
    ahead, so the second WriteBack is answered early too, and both entries must
    stay until their data has left. Each WriteBack's beats must carry its own
    line, sectors and data.
    """
    env = ClientEnv(dut, SEED + 2)
    env.home.wb_ack_early = True
    acked = []

    def observe(direction, name, beat):
        if direction == "in" and name == "rsp" and beat.op == defs.FAB_WB_ACK:
            acked.append(beat.txn)

    env.fabric.observers.append(observe)
    env.fabric.held.add("dat")
    await env.start()
    first = BASE + 0x2003
    second = first + SET_STRIDE * 9
    env.write(first, whole_line(env))
    await answered(env)
    for line in same_set(first, 8, first=20):
        env.read(line, 0x01)
    await answered(env)
    await env.wait_for(lambda: acked, 500, "WbAck of the first victim")

    env.write(second, {16 * sector + index: env.rng.getrandbits(8) for sector in range(4) for index in range(16)})
    await answered(env)
    for line in same_set(first, 8, first=40):
        env.read(line, 0x01)
    await answered(env)
    # the second WriteBack leaves while the first one's data still waits
    await env.cycles(20)
    if env.fabric.available["dat"] or env.home.stats["wb_ack_early"] != 2:
        raise TestbenchError("testbench: a data credit was given or the two WbAcks did not come early")

    env.fabric.held.discard("dat")
    await env.drain()
    for line in (first, second):
        env.read(line, 0xFF)
    await finish(env)
    if env.home.stats["wb_ack_early"] != 2:
        raise TestbenchError(f"{env.home.stats['wb_ack_early']} WriteBacks for the two victims")


class PortWait:
    """Longest time an offer waits on a valid-ready port, counted from its first offered cycle."""

    def __init__(self, valid, ready):
        self.valid = valid
        self.ready = ready
        self.start = None
        self.waits = []

    def sample(self, cycle):
        if not value_of(self.valid):
            self.start = None
            return None
        if self.start is None:
            self.start = cycle
        if not value_of(self.ready):
            return None
        start, self.start = self.start, None
        self.waits.append((start, cycle - start))
        return start


# A snoop with room in its queues waits at most five cycles, plus one for each
# completion that stage 0 takes first. Two merges in stages 1 and 2 hold it for
# two cycles, and no write then follows a write or enters its set. The worst
# case adds a read that follows the snoop before it into the set, and a merge
# on each side of that read.
SNOOP_WAIT_LIMIT = 5
# A snoop taken in cycle t pushes its SnpResp in stage 3 at t + 4 (the issue
# register adds a cycle before the banks), and the
# response queue and the fabric port add a cycle each while the home has
# response credits to spare, as it does here.
SNOOP_ANSWER_LIMIT = 6
# A read gets a slot within four cycles by taking turns with writes, and the
# snoop or completion that may come first costs up to four more each.
READ_WAIT_LIMIT = 12
WRITE_STREAM = 1200
EPISODE_GAP = 16
MISS_ROUND_TRIP = 80


@cocotb.test()
async def snoops_through_write_hits(dut):
    """Snoops, reads and misses of other lines make progress through a stream of one-sector write hits.

    One line per set is written to M first, then 1,200 one-sector writes hit
    them at one a cycle, in set order, always in the first four sectors, so
    the write merge takes a bank of the first fill lane in every cycle. Every
    16 cycles a line of another tag is read (a miss, which needs a fill and a
    completion), read again (a hit) and then snooped; one snoop comes early in
    the stream. Every snoop and read must be taken by the client, and every
    SnpResp sent, within the limits above, and every answer must come.
    """
    env = ClientEnv(dut, SEED + 3, extra_sector_rate=0.0)
    await env.start()
    sets = 8
    write_lines = [BASE + 0x4000 + index for index in range(sets)]
    for line in write_lines:
        env.write(line, whole_line(env))
    early = BASE + 0x4000 + sets * 40
    env.read(early, 0xFF)
    await env.drain()

    snoop_port = PortWait(dut.csnp_valid, dut.csnp_ready)
    read_port = PortWait(dut.s_req_valid, dut.s_req_ready)
    comp_acks = []
    snoop_waits = []
    snoop_answers = []

    def watch(env):
        start = snoop_port.sample(env.cycle)
        if start is not None:
            snoop_waits.append((start, env.cycle, value_of(dut.csnp_txn)))
        read_port.sample(env.cycle)

    def observe(direction, name, beat):
        if direction == "out" and name == "rsp" and beat.op == defs.FAB_COMP_ACK:
            comp_acks.append(env.cycle)
        if direction == "out" and name == "rsp" and beat.op == defs.FAB_SNP_RESP:
            snoop_answers.append((env.cycle, beat.txn))

    env.hooks.append(watch)
    env.fabric.observers.append(observe)
    streaming = True

    def episodes():
        index = 0
        while streaming:
            line = BASE + 0x4000 + sets * (1 + index // sets) + index % sets
            env.read(line, 0xFF)
            yield MISS_ROUND_TRIP // 2
            env.read(line, 1 << (index % 8), hit_candidate=True)
            yield MISS_ROUND_TRIP // 2
            env.home.probe(line, index % 4 != 3)
            index += 1
            yield EPISODE_GAP

    sent = 0
    snooped_early = False
    first_cycle = env.cycle
    while sent < WRITE_STREAM:
        while sent < WRITE_STREAM and len(env.link.wrt_queue) < 4:
            line = write_lines[sent % sets]
            sector = (sent // sets) % 4
            env.write(line, {16 * sector + offset: env.rng.getrandbits(8) for offset in range(16)})
            sent += 1
        if sent >= 12 and not snooped_early:
            snooped_early = True
            env.home.probe(early, False)
            env.sched.spawn(episodes())
        await env.cycles(1)
    streaming = False
    stream_cycles = env.cycle - first_cycle
    await finish(env)

    dut._log.info(f"{WRITE_STREAM} writes offered over {stream_cycles} cycles, {len(snoop_waits)} snoops, "
                  f"{len(read_port.waits)} reads")
    if len(snoop_waits) < WRITE_STREAM // (MISS_ROUND_TRIP + EPISODE_GAP):
        raise TestbenchError(f"testbench: only {len(snoop_waits)} snoops reached the client")
    late = []
    answer_delays = []
    for start, taken, txn in snoop_waits:
        completions = sum(1 for cycle in comp_acks if start <= cycle <= taken + 8)
        if taken - start > SNOOP_WAIT_LIMIT + completions:
            late.append(f"offered in cycle {start}, taken after {taken - start} ({completions} completions)")
        answer = next((cycle for cycle, answer_txn in snoop_answers if answer_txn == txn and cycle > taken), None)
        if answer is None or answer - taken > SNOOP_ANSWER_LIMIT:
            late.append(f"taken in cycle {taken}, SnpResp in cycle {answer}")
        else:
            answer_delays.append(answer - taken)
    worst_read = max(wait for _, wait in read_port.waits)
    dut._log.info(f"longest snoop wait {max(taken - start for start, taken, _ in snoop_waits)} cycles, "
                  f"longest from take to SnpResp {max(answer_delays, default=None)}, "
                  f"longest read wait {worst_read} cycles")
    if late:
        raise TestbenchError(f"{len(late)} snoops over their limits: " + "; ".join(late[:4]))
    if worst_read > READ_WAIT_LIMIT:
        raise TestbenchError(f"a read waited {worst_read} cycles, limit {READ_WAIT_LIMIT}")


@cocotb.test()
async def chain_middle_error(dut):
    """Eight 16-byte reads of an absent line open three chained miss entries. The
    first Comp is good and the other two carry an error, so the line the first
    entry filled must stay, and a later read of its sector must hit."""
    from test_client import FabricLog

    env = ClientEnv(dut, SEED + 77, extra_sector_rate=0.0)
    await env.start()
    log = FabricLog(env)
    home = env.home
    line = BASE + 0x7300
    env.board.error_lines[line] = defs.ERR_DECERR
    home.client_read_delay = 150
    for sector in range(defs.SECTORS):
        env.read(line, 1 << sector)
    await env.cycles(260)
    home.fail_lines[line] = defs.ERR_DECERR
    await env.drain(20000)
    home.fail_lines.pop(line, None)
    home.client_read_delay = 0
    requests = [(beat.op, beat.txn, beat.mask) for beat in log.requests(line)]
    assert len(requests) == 3, f"expected three chained requests of the line, saw {requests}"
    log.clear()
    env.read(line, 0x01)
    await env.drain(5000)
    again = [(beat.op, beat.txn, beat.mask) for beat in log.requests(line)]
    assert not again, f"line lost after the error Comps: a read of sector 0 sent {again}"


@cocotb.test()
async def read_through_write_stream_of_its_set(dut):
    """A read of a set gets a slot while one-sector write hits stream into that set.

    Two lines of one set are made M, then 400 one-sector writes of whole
    sectors hit the first line back to back. A write may follow a write of its
    set two cycles behind, and with a read waiting it takes every other
    cycle. In the cycle between, the write one ahead holds a read of its set,
    and in the cycle of the next write the merge two ahead holds every read.
    A read of the second line, offered once the stream runs, must still be
    taken within the limit that reads have against write streams.
    """
    env = ClientEnv(dut, SEED + 78, extra_sector_rate=0.0)
    await env.start()
    written = BASE + 0x7400
    other = written + SET_STRIDE
    for line in (written, other):
        env.write(line, whole_line(env))
    await env.drain()

    read_port = PortWait(dut.s_req_valid, dut.s_req_ready)
    env.hooks.append(lambda env: read_port.sample(env.cycle))
    writes = 400
    sent = 0
    first_cycle = env.cycle
    while sent < writes:
        while sent < writes and len(env.link.wrt_queue) < 4:
            sector = sent % 4
            env.write(written, {16 * sector + offset: env.rng.getrandbits(8) for offset in range(16)})
            sent += 1
        if sent == 20:
            env.read(other, 0x10, hit_candidate=True)
        await env.cycles(1)
    stream_cycles = env.cycle - first_cycle
    await finish(env)

    worst_read = max(wait for _, wait in read_port.waits)
    dut._log.info(f"{writes} writes offered over {stream_cycles} cycles, the read waited {worst_read} cycles")
    if worst_read > READ_WAIT_LIMIT:
        raise TestbenchError(f"the read waited {worst_read} cycles behind writes of its set, "
                             f"limit {READ_WAIT_LIMIT}")


SNOOP_STREAM = 400
# A ReadSectors that hits has its one-beat ReadData on m_dat five cycles after
# it is taken, and the link side offers it a cycle after it is queued
HIT_ANSWER_CYCLES = 6


@cocotb.test()
async def completion_under_snoops_of_its_set(dut):
    """A miss completes, and a hit of its set is answered, while snoops of that set come every three cycles.

    A line is read while it misses, and 400 snoops of other lines in its set
    are queued at the home, which sends them as fast as the client takes
    them, one every three cycles. A completion waits while an operation of
    its set is in stages i to 2, so it must still find a slot between the
    snoops. Reads of the set wait while the completion waits, so a read hit
    of another line in the set, offered while the snoops run, must be
    answered within the limit that reads have to be taken plus the hit
    latency.
    """
    env = ClientEnv(dut, SEED + 79, extra_sector_rate=0.0)
    await env.start()
    line = BASE + 0x7511
    held = line + SET_STRIDE * (SNOOP_STREAM + 1)
    others = same_set(line, SNOOP_STREAM)
    env.read(held, 0xFF)
    await env.drain()

    answered = {}
    snoops_taken = []

    def observe(cycle, record, slots):
        answered[record.line] = cycle

    def watch(env):
        if value_of(dut.csnp_valid) and value_of(dut.csnp_ready):
            snoops_taken.append(env.cycle)

    env.answer_observers.append(observe)
    env.hooks.append(watch)
    env.home.client_read_delay = 60
    env.read(line, 0xFF)
    await env.cycles(20)
    for index, other in enumerate(others):
        env.home.probe(other, index % 2 == 0)
    await env.cycles(200)
    answered.pop(held, None)
    hit_offered = env.cycle
    env.read(held, 0x01, hit_candidate=True)
    await env.wait_for(lambda: len(snoops_taken) == SNOOP_STREAM, 5000, "every snoop taken")
    last_snoop = snoops_taken[-1]
    env.home.client_read_delay = 0
    await finish(env)

    hit_wait = answered[held] - hit_offered
    dut._log.info(f"{SNOOP_STREAM} snoops taken from cycle {snoops_taken[0]} to {last_snoop}; the miss was answered "
                  f"at cycle {answered.get(line)}, the hit {hit_wait} cycles after it was offered")
    late = []
    if answered[line] > last_snoop:
        late.append(f"the miss was answered at cycle {answered[line]}, only after the snoops of its set stopped "
                    f"at cycle {last_snoop}")
    if hit_wait > READ_WAIT_LIMIT + HIT_ANSWER_CYCLES:
        late.append(f"a read hit of the set was answered {hit_wait} cycles after it was offered, limit "
                    f"{READ_WAIT_LIMIT + HIT_ANSWER_CYCLES}")
    if late:
        raise TestbenchError("; ".join(late))
