"""Client tests: hits, misses, writes, snoops against misses and writebacks, full queues and reset."""

import os

import cocotb

import client_cover
from client_env import ClientEnv, TestbenchError, value_of
from dv.model import defs

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SCALE = int(os.environ.get("RK_TEST_SCALE", "1"))

# Lines that share every index bit below 64, so they meet in one set at any size up to 64 sets
SET_STRIDE = 64
BASE = 0x1000


def same_set(line, count):
    return [line + SET_STRIDE * (index + 1) for index in range(count)]


async def finish(env, name):
    await env.drain()
    client_cover.export(name)
    env.dut._log.info(env.summary())


async def read_wait(env, line, mask, limit=3000):
    env.read(line, mask)
    await env.drain(limit)


def whole_line(env):
    return {offset: env.rng.getrandbits(8) for offset in range(defs.LINE_BYTES)}


async def evict(env, line):
    """Push `line` out of the client by reading lines of its set."""
    for other in same_set(line, 12):
        env.read(other, 0x01)
    await env.drain()


@cocotb.test()
async def hits_misses_partial(dut):
    """Misses, hits and partial hits, single sectors to whole lines, and follow-ups on one tag."""
    env = ClientEnv(dut, SEED, extra_sector_rate=0.0)
    await env.start()
    await env.cycles(40)
    for name, count in env.fabric.credit_seen.items():
        if count < 1:
            raise TestbenchError(f"no {name} credit returned within 40 cycles of reset")
    lines = [BASE + index for index in range(24)]
    for line in lines:
        await read_wait(env, line, 0x03)
    for line in lines:
        env.read(line, 0x03)
    await env.drain()
    for line in lines:
        client_cover.event("partial_hit")
        env.read(line, 0xFF)
    await env.drain()
    # batches of 150, since every queued read holds one of the 256 tags
    for _ in range(SCALE):
        for _ in range(150):
            env.read(env.rng.choice(lines), env.rng.randint(1, 255))
        await env.drain()

    # follow-ups: disjoint masks under one tag, answers in any order
    for line in lines[:8]:
        tag = env.read(line + 0x100, 0x0F)
        env.read(line + 0x100, 0xF0, tag=tag)
        client_cover.event("follow_up_same_tag")
    await finish(env, "hits_misses_partial")


@cocotb.test()
async def byte_masked_writes(dut):
    """Full and partial sector writes to held and absent lines, each read back."""
    env = ClientEnv(dut, SEED + 1)
    await env.start()
    lines = [BASE + 0x200 + index for index in range(16)]
    for line in lines[:8]:
        await read_wait(env, line, 0xFF)
    for round_index in range(3 * SCALE):
        for line in lines:
            env.write(line, env.random_write(line, partial_rate=0.5 if round_index else 0.0))
        await env.drain()
        for line in lines:
            env.read(line, 0xFF)
        await env.drain()
    # back to back writes of one line are performed in arrival order
    for line in lines[:4]:
        for _ in range(4):
            env.write(line, env.random_write(line))
        env.read(line, 0xFF)
    await env.drain()
    for line in lines[:4]:
        env.read(line, 0xFF)
    await finish(env, "byte_masked_writes")


async def snoop_meets_read(env, line, gpu_write, cpu, invalidate):
    """Let a home snoop of `line` reach the client while its own RdShared or RdUnique waits behind it."""
    env.home.serve_delay = 60
    if invalidate:
        done = env.home.probe(line, True)
    else:
        done = env.spawn(env.cpu_access(cpu, line))
    if gpu_write:
        env.write(line, env.random_write(line))
    else:
        env.read(line, 0xFC)
    await env.wait_event(done, 3000, f"home snoop of line {line:#x}")
    await env.drain()
    env.home.serve_delay = 0
    env.read(line, 0xFF)
    await env.drain()


@cocotb.test()
async def snoops_against_misses(dut):
    """SnpShared and SnpInvalid while the client's RdShared or RdUnique of the line is outstanding."""
    env = ClientEnv(dut, SEED + 2, extra_sector_rate=0.0)
    await env.start()
    cpu = env.home.cpus[0]
    cases = [(gpu_write, invalidate) for gpu_write in (False, True) for invalidate in (False, True)]
    line = BASE + 0x400
    for _ in range(2 * SCALE):
        for gpu_write, invalidate in cases:
            await read_wait(env, line, 0x03)
            await snoop_meets_read(env, line, gpu_write, cpu, invalidate)
            # the CPU stores after its snoop: the client must not keep the old sectors
            if invalidate:
                await env.wait_event(env.spawn(env.cpu_access(cpu, line, whole_line(env))), 3000, "CPU store")
                await read_wait(env, line, 0xFF)
            line += 1
    counts = env.fabric.counts
    for name in ("snp_shared_vs_rd_shared_in_flight", "snp_invalid_vs_rd_shared_in_flight",
                 "snp_shared_vs_rd_unique_in_flight", "snp_invalid_vs_rd_unique_in_flight"):
        if not counts.get(name):
            raise TestbenchError(f"no {name.replace('_', ' ')} was produced")
    await finish(env, "snoops_against_misses")


@cocotb.test()
async def snoops_against_writebacks(dut):
    """A snoop that takes a line whose WriteBack waits at the home; the WriteBack is then stale."""
    env = ClientEnv(dut, SEED + 3, extra_sector_rate=0.0)
    await env.start()
    cpu = env.home.cpus[1]
    line = BASE + 0x600
    for round_index in range(4 * SCALE):
        invalidate = bool(round_index % 2)
        env.write(line, env.random_write(line))
        await env.drain()
        env.home.serve_delay = 80
        done = env.home.probe(line, True) if invalidate else env.spawn(env.cpu_access(cpu, line))
        for other in same_set(line, 12):
            env.read(other, 0x01)
        await env.wait_event(done, 4000, f"snoop of line {line:#x}")
        await env.drain()
        env.home.serve_delay = 0
        await read_wait(env, line, 0xFF)
        await env.wait_event(env.spawn(env.cpu_access(cpu, line)), 3000, "CPU load")
        line += 1
    if not (env.fabric.counts.get("snp_shared_vs_writeback_in_flight")
            or env.fabric.counts.get("snp_invalid_vs_writeback_in_flight")):
        raise TestbenchError("no snoop reached the home while a WriteBack of its line was outstanding")
    await finish(env, "snoops_against_writebacks")


@cocotb.test()
async def data_loss_case(dut):
    """A CPU holds the line Modified with every sector dirty; a GPU write of one whole sector keeps the other seven."""
    env = ClientEnv(dut, SEED + 4, extra_sector_rate=0.0)
    await env.start()
    cpu = env.home.cpus[0]
    for index in range(4 * SCALE):
        line = BASE + 0x800 + index
        await env.wait_event(env.spawn(env.cpu_access(cpu, line, whole_line(env))), 3000, "CPU store")
        sector = index % defs.SECTORS
        env.write(line, {16 * sector + offset: env.rng.getrandbits(8) for offset in range(16)})
        await env.drain()
        client_cover.event("data_loss_case")
        await read_wait(env, line, 0xFF)
        # on eviction the seven moved sectors go back with the written one
        await evict(env, line)
        await env.wait_event(env.spawn(env.cpu_access(cpu, line)), 3000, "CPU load")
        await read_wait(env, line, 0xFF)
    if not env.fabric.counts.get("fill_with_dirty_sectors"):
        raise TestbenchError("no fill carried a previous owner's dirty sectors")
    await finish(env, "data_loss_case")


# Sectors held before the read, and sectors read
FILL_RACE_READS = [(0, 0x01), (0, 0x06), (0, 0x0F), (0, 0x18), (0, 0xFF), (0x01, 0x03), (0x0F, 0xFF), (0x81, 0xFF)]
FILL_RACE_DELAYS = range(7)
FILL_RACE_HOLD_AFTER_SNOOP = 4
FILL_RACE_HOLD_LIMIT = 64


def line_bytes(mask, slots):
    observed = {}
    for sector, slot in zip(defs.mask_sectors(mask), slots):
        for index, value in enumerate(slot.to_bytes(16, "little")):
            observed[16 * sector + index] = value
    return observed


def beat_line(beat):
    return getattr(beat, "line", None)


class FillRace:
    """One GPU read miss whose line a CPU request takes as soon as the home allows after the fill.

    The home sends no snoop of the line between Comp and CompAck, so the
    earliest snoop follows the CompAck by one cycle. A delay of 0 queues the
    CPU request behind the client's transaction at the last fill beat, and a
    delay of d starts it d cycles after the CompAck.
    """

    def __init__(self, env, line, mask, snoop, delay, hold):
        self.env = env
        self.line = line
        self.mask = mask
        self.snoop = snoop
        self.delay = delay
        self.hold = hold
        self.tag = None
        self.fill_txn = None
        self.last_fill = None
        self.comp_ack = None
        self.filled = None
        self.snoop_cycle = None
        self.answer_cycle = None
        self.done = None

    def on_fabric(self, direction, name, beat):
        env = self.env
        if direction == "out":
            if (name == "rsp" and beat.op == defs.FAB_COMP_ACK and beat.txn == self.fill_txn
                    and self.comp_ack is None):
                self.comp_ack = env.cycle
                if self.delay:
                    self.done = env.spawn(self.cpu_request(self.delay - 1))
            return
        if beat_line(beat) != self.line:
            return
        if name == "dat" and beat.kind == defs.FAB_DAT_FILL and self.last_fill is None:
            if any(other.kind == defs.FAB_DAT_FILL and other.txn == beat.txn for other in env.home.dat_out):
                return
            self.last_fill = env.cycle
            self.fill_txn = beat.txn
            self.filled = env.memory.image(self.line)
            env.link.dat_hold = self.hold
            if not self.delay:
                self.done = env.spawn(self.cpu_request(0))
        elif name == "snp" and self.snoop_cycle is None:
            self.snoop_cycle = env.cycle

    def cpu_request(self, wait):
        env = self.env
        cpu = env.home.cpus[0]
        if wait:
            yield wait
        if self.snoop == "snp_invalid":
            yield env.home.probe(self.line, True)
        elif self.snoop == "snp_invalid_then_store":
            yield from env.cpu_access(cpu, self.line, whole_line(env))
        else:
            yield from env.cpu_access(cpu, self.line)

    def on_cycle(self):
        env = self.env
        if not env.link.dat_hold:
            return
        if self.snoop_cycle is not None and env.cycle >= self.snoop_cycle + FILL_RACE_HOLD_AFTER_SNOOP:
            env.link.dat_hold = False
        elif env.cycle >= self.last_fill + FILL_RACE_HOLD_LIMIT:
            env.link.dat_hold = False

    def on_answer(self, cycle, record, slots):
        if record.tag != self.tag or record.mask != self.mask:
            return
        self.answer_cycle = cycle
        what = (f"ReadData of line {self.line:#x} mask {self.mask:#04x}, {self.snoop} "
                f"{self.delay} cycles after the last fill beat")
        if self.filled is None:
            raise TestbenchError(f"{what}: the answer left before the line was filled")
        observed = line_bytes(self.mask, slots)
        wrong = sorted(offset for offset, value in observed.items() if self.filled[offset] != value)
        if wrong:
            seen = [observed[offset] for offset in wrong[:4]]
            filled = [self.filled[offset] for offset in wrong[:4]]
            raise TestbenchError(f"{what}: bytes {wrong[:8]} differ from the filled line "
                                 f"(seen {seen}, filled {filled})")

    def finish(self):
        what = f"line {self.line:#x} mask {self.mask:#04x} {self.snoop} delay {self.delay}"
        if self.answer_cycle is None:
            raise TestbenchError(f"{what}: no ReadData")
        if self.snoop_cycle is None:
            raise TestbenchError(f"{what}: no snoop reached the client")
        first = "snoop_first" if self.snoop_cycle <= self.answer_cycle else "read_data_first"
        client_cover.fill_race(self.snoop, self.snoop_cycle - self.comp_ack, first)
        return self.snoop_cycle - self.last_fill, self.snoop_cycle - self.comp_ack, first


@cocotb.test()
async def coherence_snoop_after_client_fill(dut):
    """The race of dv/tests/cases/coherence_snoop_after_client_fill.txt on a CPU-memory line.

    After the last fill beat of a GPU read miss a CPU request for the line
    is started, so its SnpInvalid or SnpShared reaches the client 1 to 7
    cycles after the CompAck, with ReadData free to leave or held until after
    the snoop. The ReadData must carry the filled line.
    """
    env = ClientEnv(dut, SEED + 10, extra_sector_rate=0.0)
    await env.start()
    races = []
    env.fabric.observers.append(lambda *args: races[-1].on_fabric(*args) if races else None)
    env.answer_observers.append(lambda *args: races[-1].on_answer(*args) if races else None)
    env.hooks.append(lambda _: races[-1].on_cycle() if races and races[-1].last_fill is not None else None)
    line = BASE + 0x1800
    outcomes = {}
    for snoop in client_cover.FILL_RACE_SNOOPS:
        for hold in (False, True):
            for held, mask in FILL_RACE_READS:
                for delay in FILL_RACE_DELAYS:
                    if held:
                        await read_wait(env, line, held)
                    race = FillRace(env, line, mask, snoop, delay, hold)
                    races.append(race)
                    race.tag = env.read(line, mask)
                    await env.wait_for(lambda: race.done is not None, 3000, f"fill of line {line:#x}")
                    await env.wait_event(race.done, 3000, f"CPU request of line {line:#x} after its fill")
                    await env.drain()
                    outcome = race.finish()
                    outcomes[outcome] = outcomes.get(outcome, 0) + 1
                    line += 1
    env.dut._log.info("snoop cycles after the last fill beat, after CompAck, order: count " + ", ".join(
        f"{offset} {after} {first}: {count}" for (offset, after, first), count in sorted(outcomes.items())))
    if not any(first == "snoop_first" for _, _, first in outcomes):
        raise TestbenchError("no snoop reached the client before its ReadData left")
    await finish(env, "coherence_snoop_after_client_fill")


# Sectors a CPU writes whole, GPU bytes per sector, and how the CPU gets the line back
RDUNIQUE_CASES = [
    ((0, 1), {0: 5}, "ownership"),
    (tuple(range(8)), {5: 9}, "ownership"),
    ((1, 6), {3: 1}, "ownership"),
    ((2, 3, 4), {4: 15, 7: 3}, "ownership"),
    ((0, 1), {0: 5}, "eviction"),
    ((1, 6), {6: 8, 2: 2}, "eviction"),
]


@cocotb.test()
async def coherence_rdunique_keeps_other_dirty_sectors(dut):
    """The steps of dv/tests/cases/coherence_rdunique_keeps_other_dirty_sectors.txt.

    A CPU holds the line M with some sectors dirty, and a GPU write covers part
    of a sector. The client's RdUnique must ask for that sector, keep every
    sector the fill marks dirty, and give all of them back when a CPU takes the
    line again or when it is evicted. The home here leaves memory with its old
    copy of the sectors that move dirty, so a dropped sector shows as stale data
    in the CPU load.
    """
    env = ClientEnv(dut, SEED + 11, extra_sector_rate=0.0)
    env.home.dirty_moves_to_client = True
    await env.start()
    first_cpu, second_cpu = env.home.cpus[:2]
    seen = []
    env.fabric.observers.append(lambda direction, name, beat: seen.append((direction, name, beat))
                                if direction == "out" or name in ("rsp", "dat") else None)
    for index, (cpu_sectors, gpu_bytes, give_back) in enumerate(RDUNIQUE_CASES * SCALE):
        line = BASE + 0x1C00 + index
        what = f"line {line:#x} CPU sectors {cpu_sectors} GPU sectors {sorted(gpu_bytes)} {give_back}"

        # CPU claims the line and dirties whole sectors
        cpu_written = {16 * sector + offset: env.rng.getrandbits(8) for sector in cpu_sectors for offset in range(16)}
        stored = await env.wait_event(env.spawn(env.cpu_access(first_cpu, line, cpu_written)), 3000, "CPU store")
        if not stored:
            raise TestbenchError(f"{what}: the CPU store was not performed")

        # GPU writes part of a sector
        gpu_written = {}
        for sector, count in gpu_bytes.items():
            for offset in env.rng.sample(range(16), count):
                gpu_written[16 * sector + offset] = env.rng.getrandbits(8)
        seen.clear()
        env.write(line, gpu_written)
        await env.drain()

        # RdUnique asks for the partly written sectors, the fill brings the CPU's dirty ones
        partial = sum(1 << sector for sector in gpu_bytes)
        unique = [beat for direction, name, beat in seen if direction == "out" and name == "req"
                  and beat.op == defs.FAB_RD_UNIQUE and beat.line == line]
        if len(unique) != 1:
            raise TestbenchError(f"{what}: {len(unique)} RdUnique of the line, expected one")
        if partial & ~unique[0].mask:
            raise TestbenchError(f"{what}: RdUnique mask {unique[0].mask:#04x} leaves out partly written "
                                 f"sectors {partial & ~unique[0].mask:#04x}")
        moved = 0
        for direction, name, beat in seen:
            if name == "dat" and direction == "in" and beat.kind == defs.FAB_DAT_FILL and beat.txn == unique[0].txn:
                moved |= (beat.dirty & 0xF) << (4 * beat.half)
        cpu_mask = sum(1 << sector for sector in cpu_sectors)
        if moved != cpu_mask:
            raise TestbenchError(f"{what}: testbench: fill marked {moved:#04x} dirty, expected {cpu_mask:#04x}")
        memory_image = env.home.image(line)
        newest = env.memory.image(line)
        if any(memory_image[16 * sector:16 * sector + 16] == newest[16 * sector:16 * sector + 16]
               for sector in cpu_sectors):
            raise TestbenchError(f"{what}: testbench: memory already holds the moved dirty sectors")
        client_cover.event("rd_unique_keeps_other_dirty_sectors")
        await read_wait(env, line, 0xFF)

        # the CPU takes the line again, and every dirty sector comes back
        seen.clear()
        if give_back == "ownership":
            done = env.spawn(env.cpu_access(second_cpu, line, {}))
            await env.wait_event(done, 3000, "CPU ownership request")
            returned = 0
            for direction, name, beat in seen:
                if direction == "out" and name == "dat" and beat.kind == defs.FAB_DAT_SNP and beat.line == line:
                    returned |= ((beat.sectors & beat.dirty) & 0xF) << (4 * beat.half)
            source = "snoop data"
        else:
            await evict(env, line)
            returned = 0
            for direction, name, beat in seen:
                if direction == "out" and name == "req" and beat.op == defs.FAB_WRITE_BACK and beat.line == line:
                    returned |= beat.mask
            source = "WriteBack"
        expected = cpu_mask | partial
        if expected & ~returned:
            raise TestbenchError(f"{what}: {source} gives back sectors {returned:#04x} as dirty, "
                                 f"missing {expected & ~returned:#04x}")
        await env.wait_event(env.spawn(env.cpu_access(second_cpu, line)), 3000, "CPU load")
        await env.drain()
    await finish(env, "coherence_rdunique_keeps_other_dirty_sectors")


@cocotb.test()
async def writeback_buffer_full(dut):
    """Dirty evictions with WbAck held back fill all 32 writeback entries; nothing is lost."""
    env = ClientEnv(dut, SEED + 5, wb_ack_delay=700, extra_sector_rate=0.0)
    env.watchdog = 2000
    await env.start()
    lines = [BASE + 0xA00 + index for index in range(64)]
    written = {}
    for line in lines:
        written[line] = env.write(line, env.random_write(line, partial_rate=0.3))
    await env.drain()
    others = [BASE + 0xC00 + index for index in range(80)]
    for line in others:
        env.read(line, 0x01)
    await env.drain(limit=30000)
    if env.fabric.max_writebacks != 32:
        raise TestbenchError(f"at most {env.fabric.max_writebacks} WriteBacks outstanding, expected exactly 32")
    env.home.wb_ack_delay = 0
    for line in lines:
        env.read(line, 0xFF)
    await finish(env, "writeback_buffer_full")


async def random_operation(env, lines, outstanding_limit):
    """One random GPU read or write of the lines, once fewer than the limit of link requests are open."""
    rng = env.rng
    while env.link_outstanding() > outstanding_limit:
        await env.cycles(1)
    line = rng.choice(lines)
    if rng.random() < 0.35:
        env.write(line, env.random_write(line))
    else:
        env.read(line, rng.randint(1, 255))
    if rng.random() < 0.3:
        await env.cycles(rng.randint(1, 6))


async def random_mixed(env, name, operations, lines, cpu_operations):
    for cpu in env.home.cpus:
        env.sched.spawn(env.cpu_agent(cpu, lines, cpu_operations))
    for _ in range(operations):
        await random_operation(env, lines, 48)
    await env.drain(limit=40000)
    await finish(env, name)


@cocotb.test()
async def random_backpressure(dut):
    """Random reads, writes, CPU loads, stores and evictions with back-pressure on every channel."""
    env = ClientEnv(dut, SEED + 6)
    env.link.req_gap = 0.2
    env.link.wrt_gap = 0.2
    env.link.dat_ready_rate = 0.6
    env.link.rsp_ready_rate = 0.6
    env.fabric.hold_rate = 0.3
    env.fabric.send_gap_rate = 0.2
    await env.start()
    lines = [BASE + 0xE00 + SET_STRIDE * (index % 4) + index // 4 for index in range(96)]
    await random_mixed(env, "random_backpressure", 500 * SCALE, lines, 40 * SCALE)


@cocotb.test()
async def scarce_credits(dut):
    """One credit on every fabric channel into the home, returned slowly, under mixed traffic."""
    env = ClientEnv(dut, SEED + 7)
    env.fabric.initial = {name: 1 for name in env.fabric.initial}
    env.fabric.hold_rate = 0.6
    env.link.dat_ready_rate = 0.8
    await env.start()
    lines = [BASE + 0x1200 + index for index in range(80)]
    await random_mixed(env, "scarce_credits", 300 * SCALE, lines, 25 * SCALE)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset under traffic; the home poisons what the client owned, and a request waits in the first cycle after."""
    env = ClientEnv(dut, SEED + 8)
    await env.start()
    lines = [BASE + 0x1400 + index for index in range(40)]
    for line in lines[:20]:
        env.write(line, env.random_write(line))
    await env.drain()
    for line in lines:
        env.read(line, env.rng.randint(1, 255))
        env.write(env.rng.choice(lines), env.random_write(line))
    await env.cycles(40)
    env.reset(6)
    await env.cycles(3)
    # offered through reset, taken once ready rises
    env.read(lines[25], 0xFF)
    await env.wait_for(lambda: env.rst_value == 1, 50, "reset release")
    await env.drain()
    if not env.first_cycle_taken:
        raise TestbenchError("the read offered from the first cycle after reset was not taken")
    for line in lines:
        env.read(line, 0xFF)
    await env.drain()
    for line in lines[20:]:
        env.write(line, env.random_write(line))
    await env.drain()
    for line in lines[20:]:
        env.read(line, 0xFF)
    await finish(env, "reset_in_traffic")


@cocotb.test()
async def link_down_orphans(dut):
    """Requests taken before a link down are finished locally and never answered; new ones are served."""
    env = ClientEnv(dut, SEED + 9, ddr_latency=200)
    await env.start()
    lines = [BASE + 0x1600 + index for index in range(32)]
    for line in lines[:16]:
        env.read(line, env.rng.randint(1, 255))
        env.write(lines[16 + line % 16], env.random_write(line))
    await env.cycles(60)
    env.link_drop(30)
    await env.cycles(5)
    await env.wait_for(lambda: env.link_is_up, 100, "link up again")
    env.home.ddr_latency = 20
    await env.cycles(400)
    for line in lines:
        env.read(line, 0xFF)
    await env.drain()
    for line in lines:
        env.write(line, env.random_write(line))
    await env.drain()
    for line in lines:
        env.read(line, 0xFF)
    await finish(env, "link_down_orphans")


# Writes by state: ownership, upgrades and the RdUnique mask

I_STATE, S_STATE, E_STATE, O_STATE, M_STATE = (defs.MOESI_I, defs.MOESI_S, defs.MOESI_E, defs.MOESI_O,
                                                 defs.MOESI_M)


class FabricLog:
    """Beats on the fabric ports with their cycles, for steps that check what the client asked for."""

    def __init__(self, env):
        self.env = env
        self.beats = []
        env.fabric.observers.append(self.observe)

    def observe(self, direction, name, beat):
        self.beats.append((self.env.cycle, direction, name, beat))

    def clear(self):
        self.beats.clear()

    def requests(self, line):
        return [beat for _, direction, name, beat in self.beats
                if direction == "out" and name == "req" and beat.line == line]

    def writeback_mask(self, line):
        mask = 0
        for beat in self.requests(line):
            if beat.op == defs.FAB_WRITE_BACK:
                mask |= beat.mask
        return mask


def sector_write(env, full=(), partial=()):
    """Whole sectors in `full`, 1 to 15 random bytes of each sector in `partial`."""
    written = {}
    for sector in full:
        for offset in range(16):
            written[16 * sector + offset] = env.rng.getrandbits(8)
    for sector in partial:
        for offset in env.rng.sample(range(16), env.rng.randint(1, 15)):
            written[16 * sector + offset] = env.rng.getrandbits(8)
    return written


def sectors_mask(sectors):
    return sum(1 << sector for sector in sectors)


def written_mask(written):
    return sectors_mask({offset // 16 for offset in written})


async def cpu_step(env, cpu, line, written=None, limit=3000):
    done = env.spawn(env.cpu_access(cpu, line, written))
    return await env.wait_event(done, limit, f"{cpu.name} access of line {line:#x}")


async def setup_state(env, line, state):
    """Bring the client's copy of `line` to `state`: I, E with 0x0F or 0xFF, S with 0x0F or 0xFF, or O."""
    cpu = env.home.cpus[0]
    if state == "I":
        return
    if state.startswith("S"):
        await cpu_step(env, cpu, line)
    await read_wait(env, line, 0x0F if state.endswith("_low") else 0xFF)
    if state == "O":
        env.write(line, sector_write(env, full=(1,)))
        await env.drain()
        await cpu_step(env, cpu, line)
    expected = {"E": E_STATE, "E_low": E_STATE, "S": S_STATE, "S_low": S_STATE, "O": O_STATE}[state]
    if env.home.client_state(line) != expected:
        raise TestbenchError(f"testbench: line {line:#x} is {defs.MOESI_NAMES[env.home.client_state(line)]} "
                             f"at the home, expected {state}")


# State before the write, whole sectors, partly written sectors, and the RdUnique mask (None for a hit)
WRITE_CASES = [
    ("E", (2, 5), (), None),
    ("E", (7,), (1, 3), None),
    ("E_low", (5,), (1,), None),
    ("E_low", (), (6,), 0x40),
    ("S", (0, 3), (), 0x00),
    ("S", (6,), (2,), 0x04),
    ("S_low", (1,), (6,), 0x40),
    ("O", (4,), (), 0x00),
    ("O", (), (1, 5), 0x22),
    ("I", (0, 1, 2, 3, 4, 5, 6, 7), (), 0x00),
    ("I", (4,), (3,), 0x08),
]


@cocotb.test()
async def write_hits_and_upgrades(dut):
    """Writes hit in E and M; in S, O or I they send one RdUnique asking for exactly the partly written sectors."""
    env = ClientEnv(dut, SEED + 12, extra_sector_rate=0.0)
    await env.start()
    log = FabricLog(env)
    failures = []
    for index, (state, full, partial, expected_mask) in enumerate(WRITE_CASES * SCALE):
        line = BASE + 0x2000 + index % 8 + 0x1000 * (index // 8)
        what = f"line {line:#x} in {state}, whole sectors {full}, partly written {partial}"
        await setup_state(env, line, state)
        log.clear()
        written = sector_write(env, full, partial)
        env.write(line, written)
        await env.drain()
        requests = log.requests(line)
        seen = [(beat.op, beat.mask) for beat in requests]
        if expected_mask is None:
            if requests:
                failures.append(f"{what}: a write hit sent {seen}, expected nothing")
        elif seen != [(defs.FAB_RD_UNIQUE, expected_mask)]:
            failures.append(f"{what}: sent {seen}, expected one RdUnique with mask {expected_mask:#04x}")
        if env.home.client_state(line) not in (M_STATE, E_STATE) and expected_mask is not None:
            failures.append(f"{what}: the home has the client in "
                            f"{defs.MOESI_NAMES[env.home.client_state(line)]} after the RdUnique")
        if any(cpu.state(line) != I_STATE for cpu in env.home.cpus) and expected_mask is not None:
            failures.append(f"{what}: a CPU still holds the line after the client's RdUnique")
        client_cover.event("write_hit" if expected_mask is None else
                           "write_upgrade" if expected_mask == 0 else "write_rd_unique_partial")

        # a second write to the now owned line hits
        log.clear()
        second = sector_write(env, full=(0,), partial=((partial + full)[0],))
        env.write(line, second)
        await env.drain()
        if log.requests(line):
            failures.append(f"{what}: a write to the line in M sent "
                            f"{[(beat.op, beat.mask) for beat in log.requests(line)]}")
        await read_wait(env, line, 0xFF)

        # the WriteBack carries every sector written since the home last had the data
        log.clear()
        await evict(env, line)
        returned = log.writeback_mask(line)
        needed = written_mask(written) | written_mask(second)
        if not returned:
            failures.append(f"{what}: no WriteBack of the line after twelve reads of its set")
        elif needed & ~returned:
            failures.append(f"{what}: WriteBack mask {returned:#04x} leaves out written sectors "
                            f"{needed & ~returned:#04x}")
        elif state != "O" and returned != needed:
            failures.append(f"{what}: WriteBack mask {returned:#04x}, the written sectors are {needed:#04x}")
        await cpu_step(env, env.home.cpus[1], line)
    for failure in failures:
        dut._log.error(failure)
    if failures:
        raise TestbenchError(f"{len(failures)} write cases failed, first: {failures[0]}")
    await finish(env, "write_hits_and_upgrades")


# Snoops that meet an upgrade or a partial hit's miss

def racing_cpu(env, cpu, line, store, evict):
    """A CPU load, or a whole-line store, queued at the home ahead of the client's request.

    The home snoops a CPU cache at once, so the client's request must wait a
    few cycles at the home (`client_read_delay`) for the store to land first.

    The store is performed even while a GPU write of the line is pending, which
    the line's order cannot place, so the test checks such lines itself.
    """
    home = env.home
    if store is None:
        yield home.request(cpu.name, defs.FAB_RD_SHARED, line, defs.FULL_MASK)
        return None
    yield home.request(cpu.name, defs.FAB_RD_UNIQUE, line, defs.FULL_MASK)
    entry = cpu.lines.get(line)
    if entry is None or entry[0] not in (M_STATE, E_STATE):
        raise TestbenchError(f"testbench: {cpu.name} lost line {line:#x} before its store")
    for offset, value in store.items():
        entry[1][offset] = value
        entry[2].add(offset // 16)
    entry[0] = M_STATE
    env.memory.store(line, store)
    cpu.stores += 1
    if evict:
        # the dirty line goes home before the client's RdUnique is served, so nothing moves dirty
        home.cpu_evict(cpu, line)
    return bytes(entry[1])


class LineCapture:
    """The bytes of every full-line ReadData of one line."""

    def __init__(self, env):
        self.line = None
        self.images = []
        env.answer_observers.append(self.observe)

    def observe(self, cycle, record, slots):
        if record.line == self.line and record.mask == 0xFF:
            self.images.append(bytes(line_bytes(0xFF, slots)[offset] for offset in range(defs.LINE_BYTES)))


def snoop_in_flight_counter(env):
    """Counts snoops of a line sent while a client read of that line is outstanding at the home."""
    counts = {"hits": 0}

    def observe(direction, name, beat):
        if direction == "in" and name == "snp":
            pending = [op for line, op in env.fabric.client_reads.values() if line == beat.line]
            if pending:
                counts["hits"] += 1
    env.fabric.observers.append(observe)
    return counts


def difference(seen, expected):
    wrong = [offset for offset in range(defs.LINE_BYTES) if seen[offset] != expected[offset]]
    return f"bytes {wrong[:8]} differ (seen {[seen[o] for o in wrong[:4]]}, expected {[expected[o] for o in wrong[:4]]})"


# A CPU load snoops only an owner, so it races an upgrade from O alone
UPGRADE_RACES = [(state, write, cpu) for state in ("S", "O") for write in ("whole", "partial")
                 for cpu in ("load", "store", "store_evict") if (state, cpu) != ("S", "load")]


@cocotb.test()
async def upgrade_meets_snoop(dut):
    """A write in S or O whose RdUnique waits at the home behind a CPU load or store of the line.

    The SnpShared or SnpInvalid reaches the client while its upgrade is
    outstanding. After a store the client must take the partly written sectors
    from its fill, not from the copy the snoop took away, so the final line is
    the CPU's store with the GPU's bytes over it.
    """
    env = ClientEnv(dut, SEED + 13, extra_sector_rate=0.0, cpu_count=3)
    await env.start()
    log = FabricLog(env)
    capture = LineCapture(env)
    counts = snoop_in_flight_counter(env)
    failures = []
    second_cpu, reader = env.home.cpus[1], env.home.cpus[2]
    for index, (state, write, cpu_kind) in enumerate(UPGRADE_RACES * SCALE):
        line = BASE + 0x4000 + index
        what = f"line {line:#x} in {state}, {write} write, CPU {cpu_kind} ahead"
        await setup_state(env, line, state)
        before = bytes(env.memory.image(line))
        store = whole_line(env) if cpu_kind != "load" else None
        env.home.serve_delay = 60
        env.home.client_read_delay = {"load": 0, "store": 10, "store_evict": 30}[cpu_kind]
        snoops_before = counts["hits"]
        log.clear()
        done = env.spawn(racing_cpu(env, second_cpu, line, store, cpu_kind == "store_evict"))
        await env.cycles(2)
        written = sector_write(env, full=(3, 6), partial=()) if write == "whole" else \
            sector_write(env, full=(5,), partial=(2,))
        env.write(line, written)
        await env.wait_event(done, 3000, f"{what}: CPU request")
        await env.drain()
        env.home.serve_delay = 0
        env.home.client_read_delay = 0
        if counts["hits"] == snoops_before:
            failures.append(f"{what}: testbench: no snoop reached the client while its RdUnique was outstanding")
        unique = [(beat.op, beat.mask) for beat in log.requests(line)]
        expected_mask = 0 if write == "whole" else 0x04
        if unique != [(defs.FAB_RD_UNIQUE, expected_mask)]:
            failures.append(f"{what}: sent {unique}, expected one RdUnique with mask {expected_mask:#04x}")

        base = bytearray(before) if store is None else bytearray(store[offset] for offset in range(defs.LINE_BYTES))
        for offset, value in written.items():
            base[offset] = value
        expected = bytes(base)
        capture.line = line
        capture.images.clear()
        await read_wait(env, line, 0xFF)
        if len(capture.images) != 1:
            failures.append(f"{what}: {len(capture.images)} full-line ReadData")
        elif capture.images[0] != expected:
            failures.append(f"{what}: ReadData after the race: {difference(capture.images[0], expected)}")
        await cpu_step(env, reader, line)
        seen = bytes(reader.lines[line][1]) if line in reader.lines else None
        if seen is None:
            failures.append(f"{what}: the CPU load did not fill")
        elif seen != expected:
            failures.append(f"{what}: CPU load after the race: {difference(seen, expected)}")
        client_cover.event(f"upgrade_vs_{'snp_shared' if cpu_kind == 'load' else 'snp_invalid'}")
    for failure in failures:
        dut._log.error(failure)
    if failures:
        raise TestbenchError(f"{len(failures)} upgrade races failed, first: {failures[0]}")
    await finish(env, "upgrade_meets_snoop")


# Sectors held, sectors read
ONE_COPY_READS = [(0x03, 0x0F), (0x0F, 0xFF), (0x81, 0xFF), (0x3C, 0x66), (0x01, 0x03), (0xF0, 0x1F)]


@cocotb.test()
async def partial_hit_one_copy(dut):
    """A partial hit's miss meets a CPU store queued ahead of it; every answer comes from one copy of the line.

    The client holds some sectors, and a read asks for those and others. A
    whole-line CPU store reaches the home first, so its SnpInvalid takes the
    line while the client's RdShared waits. Held sectors from before the store
    with filled sectors from after it would be a torn line. While the miss is
    in flight a read of the held sectors alone and a second read of the same
    sectors are also sent, and each of them must be one copy too. A GPU write
    afterwards must take ownership from a CPU that kept a copy, and that CPU's
    load then sees it.
    """
    env = ClientEnv(dut, SEED + 14, extra_sector_rate=0.0)
    await env.start()
    counts = snoop_in_flight_counter(env)
    log = FabricLog(env)
    cpu = env.home.cpus[1]
    missed = []
    wrong = []
    line = BASE + 0x4800
    for _ in range(SCALE):
        for held, mask in ONE_COPY_READS:
            for cpu_kind in ("store", "store_evict", "load"):
                await read_wait(env, line, held)
                store = whole_line(env) if cpu_kind != "load" else None
                env.home.serve_delay = 60
                env.home.client_read_delay = {"load": 0, "store": 10, "store_evict": 30}[cpu_kind]
                before = counts["hits"]
                done = env.spawn(racing_cpu(env, cpu, line, store, cpu_kind == "store_evict"))
                await env.cycles(2)
                env.read(line, mask)
                await env.cycles(8)
                env.read(line, held)
                env.read(line, mask)
                await env.wait_event(done, 3000, f"CPU {cpu_kind} of line {line:#x}")
                await env.drain()
                env.home.serve_delay = 0
                env.home.client_read_delay = 0
                if counts["hits"] == before:
                    missed.append(f"line {line:#x} held {held:#04x} read {mask:#04x} {cpu_kind}")
                client_cover.event("partial_hit_vs_snoop")

                # the CPU may still hold a copy, so a GPU write must take ownership from it first
                kept = cpu.state(line) != I_STATE
                log.clear()
                env.write(line, sector_write(env, full=(7,)))
                await env.drain()
                if kept and not log.requests(line):
                    wrong.append(f"line {line:#x} held {held:#04x} read {mask:#04x} {cpu_kind}: a write hit "
                                 f"while {cpu.name} holds the line {defs.MOESI_NAMES[cpu.state(line)]}")
                await cpu_step(env, cpu, line)
                line += 1
    if missed:
        raise TestbenchError(f"testbench: no snoop met the client's RdShared in {len(missed)} cases, "
                             f"first {missed[0]}")
    if wrong:
        raise TestbenchError(f"{len(wrong)} writes after the race did not take ownership, first: {wrong[0]}")
    await finish(env, "partial_hit_one_copy")


# Requests of a line while the previous CompAck waits

# First operation, second operation, on one line
COMP_ACK_CASES = [
    (("read", 0x0F), ("read", 0xF0)),
    (("read", 0x0F), ("write", 5)),
    (("write", 2), ("read", 0xF0)),
    (("write", 2), ("write", 6)),
    (("read", 0x01), ("read", 0x01)),
]


@cocotb.test()
async def next_request_before_comp_ack(dut):
    """With no response credit the CompAck of a miss cannot leave, and a second operation of the line arrives.

    The specification lets the client send the line's next request before the
    CompAck, and the home queues it behind the open transaction. Whether the
    client does so is its choice; every answer must be right either way.
    """
    env = ClientEnv(dut, SEED + 15, extra_sector_rate=0.0)
    env.fabric.held.add("rsp")
    await env.start()
    log = FabricLog(env)

    def issue(line, operation):
        kind, value = operation
        if kind == "read":
            env.read(line, value)
        else:
            env.write(line, sector_write(env, full=(value + 1,), partial=(value,)))

    lines = [BASE + 0x5800 + index for index in range(len(COMP_ACK_CASES) * SCALE)]
    for line, (first, _) in zip(lines, COMP_ACK_CASES * SCALE):
        issue(line, first)

    def filled():
        comps = {beat.txn for _, direction, name, beat in log.beats
                 if direction == "in" and name == "rsp" and beat.op == defs.FAB_COMP}
        asked = {beat.txn for _, direction, name, beat in log.beats if direction == "out" and name == "req"}
        return len(asked) == len(lines) and comps >= asked and not env.home.dat_out
    await env.wait_for(filled, 2000, "Comp and fill of every first request")
    await env.cycles(20)
    for line, (_, second) in zip(lines, COMP_ACK_CASES * SCALE):
        issue(line, second)
    await env.cycles(200)
    early = env.fabric.counts.get("request_before_comp_ack", 0)
    acks = [beat for _, direction, name, beat in log.beats if direction == "out" and name == "rsp"]
    if acks:
        raise TestbenchError(f"testbench: {len(acks)} responses left the client with no response credit")
    env.fabric.held.discard("rsp")
    await env.drain()
    for line in lines:
        env.read(line, 0xFF)
    await env.drain()
    dut._log.info(f"{early} requests of a line left before the previous CompAck")
    await finish(env, "next_request_before_comp_ack")


# Error completions and poison

READ_FAILURE = defs.ERR_DECERR
WRITE_FAILURE = defs.ERR_SLVERR


def error_answers(env, start, line):
    return [error for error in env.board.errors[start:] if error[3] == line]


@cocotb.test()
async def error_completions(dut):
    """A Comp with an error and no data: ReadError or an erroring WriteDone for every waiter, line left as it was."""
    env = ClientEnv(dut, SEED + 16, extra_sector_rate=0.0)
    await env.start()
    log = FabricLog(env)
    capture = LineCapture(env)
    home = env.home
    failures = []

    def expect(what, start, line, reads, writes, code):
        answers = error_answers(env, start, line)
        read_errors = [answer for answer in answers if answer[0] == "read"]
        write_errors = [answer for answer in answers if answer[0] == "write"]
        if len(read_errors) != reads or len(write_errors) != writes:
            failures.append(f"{what}: {len(read_errors)} ReadError and {len(write_errors)} failed WriteDone, "
                            f"expected {reads} and {writes}")
        for kind, tag, mask, _, err in answers:
            if err != code:
                failures.append(f"{what}: {kind} tag {tag} mask {mask:#04x} answered with ERR {err}, "
                                f"the home's Comp had ERR {code}")

    def fail(line, code):
        home.fail_lines[line] = code
        env.board.error_lines[line] = code

    def heal(line):
        home.fail_lines.pop(line, None)

    line = BASE + 0x5C00
    for _ in range(SCALE):
        # absent line, three reads at once
        what = f"reads of absent line {line:#x}"
        fail(line, READ_FAILURE)
        start = len(env.board.errors)
        env.read(line, 0x0F)
        env.read(line, 0x0F)
        env.read(line, 0x03)
        await env.drain()
        expect(what, start, line, 3, 0, READ_FAILURE)
        client_cover.event("read_error_waiters")

        # a follow-up under the same tag gets its own ReadError
        start = len(env.board.errors)
        tag = env.read(line, 0x0F)
        env.read(line, 0xF0, tag=tag)
        await env.drain()
        expect(f"{what}, a tag with a follow-up", start, line, 2, 0, READ_FAILURE)
        heal(line)
        await read_wait(env, line, 0xFF)
        line += 1

        # partial hit on a line held E: the held sectors stay, with no new request
        what = f"read missing sectors of line {line:#x} held E with 0x03"
        await read_wait(env, line, 0x03)
        fail(line, READ_FAILURE)
        start = len(env.board.errors)
        await read_wait(env, line, 0x0F)
        expect(what, start, line, 1, 0, READ_FAILURE)
        log.clear()
        await read_wait(env, line, 0x03)
        if log.requests(line):
            failures.append(f"{what}: the held sectors were lost, a read of them sent a request")
        if home.client_state(line) != E_STATE:
            failures.append(f"{what}: the home's state changed")
        client_cover.event("error_leaves_line")
        heal(line)
        line += 1

        # upgrade from S: not performed, the line stays S with its data
        what = f"write to line {line:#x} held S"
        await setup_state(env, line, "S")
        fail(line, WRITE_FAILURE)
        start = len(env.board.errors)
        env.write(line, sector_write(env, full=(1,), partial=(2,)))
        await env.drain()
        expect(what, start, line, 0, 1, WRITE_FAILURE)
        log.clear()
        await read_wait(env, line, 0xFF)
        if log.requests(line):
            failures.append(f"{what}: the S copy was lost after the failed upgrade")
        if home.cpus[0].state(line) != S_STATE:
            failures.append(f"{what}: the CPU's S copy was taken")
        client_cover.event("write_error")
        heal(line)
        await cpu_step(env, home.cpus[1], line)
        line += 1

        # write miss on an absent line, with reads of the line behind it
        what = f"write and reads of absent line {line:#x}"
        fail(line, WRITE_FAILURE)
        start = len(env.board.errors)
        env.write(line, sector_write(env, full=(0,), partial=(1,)))
        env.read(line, 0x02)
        env.read(line, 0x01)
        await env.drain()
        expect(what, start, line, 2, 1, WRITE_FAILURE)
        heal(line)
        await read_wait(env, line, 0xFF)
        line += 1

        # a line held M: the failed read leaves its dirty sector, which the WriteBack returns
        what = f"read missing sectors of line {line:#x} held M"
        await read_wait(env, line, 0x0F)
        env.write(line, sector_write(env, full=(6,)))
        await env.drain()
        fail(line, READ_FAILURE)
        start = len(env.board.errors)
        await read_wait(env, line, 0xF0)
        expect(what, start, line, 1, 0, READ_FAILURE)
        heal(line)
        await read_wait(env, line, 0x4F)
        log.clear()
        await evict(env, line)
        if not log.writeback_mask(line) & 0x40:
            failures.append(f"{what}: WriteBack mask {log.writeback_mask(line):#04x} lost dirty sector 6")
        await cpu_step(env, home.cpus[1], line)
        line += 1

        # a snoop takes the line while the failing request waits: the line is not brought back
        for held, operation in ((0x03, "read"), (0xFF, "write")):
            what = f"{operation} of line {line:#x} held S with {held:#04x}, SnpInvalid, then an error Comp"
            await cpu_step(env, home.cpus[0], line)
            await read_wait(env, line, held)
            fail(line, READ_FAILURE if operation == "read" else WRITE_FAILURE)
            home.serve_delay = 60
            home.client_read_delay = 10
            store = whole_line(env)
            done = env.spawn(racing_cpu(env, home.cpus[1], line, store, False))
            await env.cycles(2)
            start = len(env.board.errors)
            if operation == "read":
                env.read(line, 0x0F)
            else:
                env.write(line, sector_write(env, full=(4,), partial=(1,)))
            await env.wait_event(done, 3000, f"{what}: CPU store")
            await env.drain()
            home.serve_delay = 0
            home.client_read_delay = 0
            expect(what, start, line, int(operation == "read"), int(operation == "write"),
                   READ_FAILURE if operation == "read" else WRITE_FAILURE)
            heal(line)
            capture.line = line
            capture.images.clear()
            await read_wait(env, line, 0xFF)
            expected = bytes(store[offset] for offset in range(defs.LINE_BYTES))
            if len(capture.images) != 1 or capture.images[0] != expected:
                failures.append(f"{what}: the read after it returned the copy from before the store: "
                                f"{difference(capture.images[0], expected) if capture.images else 'no data'}")
            line += 1

    if not env.fabric.counts.get("comp_error") and not home.stats["comp_error"]:
        failures.append("testbench: no error Comp was sent")
    for failure in failures:
        dut._log.error(failure)
    if failures:
        raise TestbenchError(f"{len(failures)} error cases failed, first: {failures[0]}")
    await finish(env, "error_completions")


@cocotb.test()
async def poison_after_reset(dut):
    """Lines the client held E, O or M are poisoned by its reset until a CPU rewrites them whole."""
    env = ClientEnv(dut, SEED + 17, extra_sector_rate=0.0)
    await env.start()
    home = env.home
    base = BASE + 0x6000
    states = ["M"] * 4 + ["E"] * 3 + ["O"] * 2 + ["S"] * 3
    lines = [base + index for index in range(len(states))]
    for line, state in zip(lines, states):
        if state == "M":
            env.write(line, sector_write(env, full=(0, 1), partial=(5,)))
            await env.drain()
        else:
            await setup_state(env, line, state)
    env.reset(6)
    await env.cycles(3)
    await env.wait_for(lambda: env.rst_value == 1 and env.link_is_up, 100, "reset release")
    await env.drain()
    poisoned = [line for line, state in zip(lines, states) if state != "S"]
    for line in lines:
        if home.entry(line).poisoned != (line in poisoned):
            raise TestbenchError(f"testbench: line {line:#x} poisoned {home.entry(line).poisoned} after reset")

    failures = []
    start = len(env.board.errors)
    for line in lines:
        env.read(line, 0xFF)
        env.read(line, 0x01)
    await env.drain()
    for line in lines:
        answers = error_answers(env, start, line)
        expected = 2 if line in poisoned else 0
        if len(answers) != expected:
            failures.append(f"line {line:#x}: {len(answers)} ReadError, expected {expected}")
        for kind, tag, mask, _, err in answers:
            if err != defs.ERR_POISON:
                failures.append(f"line {line:#x}: ReadError tag {tag} mask {mask:#04x} with ERR {err}, "
                                f"the home's Comp had POISON")
    client_cover.event("poison_read_error")

    start = len(env.board.errors)
    for line in poisoned:
        env.write(line, sector_write(env, full=(3,), partial=(4,)))
    await env.drain()
    for line in poisoned:
        answers = [answer for answer in error_answers(env, start, line) if answer[0] == "write"]
        if len(answers) != 1:
            failures.append(f"line {line:#x}: {len(answers)} failed WriteDone for a write to a poisoned line")
    client_cover.event("poison_write_error")

    # a CPU store of every byte ends the poison
    for line in poisoned:
        if not await cpu_step(env, home.cpus[1], line, whole_line(env)):
            raise TestbenchError(f"testbench: the CPU store of line {line:#x} was not performed")
        if home.entry(line).poisoned:
            raise TestbenchError(f"testbench: line {line:#x} still poisoned after a whole-line store")
    client_cover.event("poison_cleared")
    start = len(env.board.errors)
    for line in lines:
        env.read(line, 0xFF)
        env.write(line, sector_write(env, full=(2,), partial=(7,)))
        env.read(line, 0xFF)
    await env.drain()
    if len(env.board.errors) != start:
        failures.append(f"{len(env.board.errors) - start} errors after the poison was cleared")
    for failure in failures:
        dut._log.error(failure)
    if failures:
        raise TestbenchError(f"{len(failures)} poison checks failed, first: {failures[0]}")
    await finish(env, "poison_after_reset")


# Back-pressure held on one channel at a time

def channel_holds(env):
    link, fabric = env.link, env.fabric

    def setter(target, name, on_value, off_value):
        return lambda on: setattr(target, name, on_value if on else off_value)

    def held(names, name):
        return lambda on: names.add(name) if on else names.discard(name)

    return [
        ("hold_read_data_ready", setter(link, "dat_hold", True, False)),
        ("hold_response_ready", setter(link, "rsp_ready_rate", 0.0, 1.0)),
        ("hold_read_sectors", setter(link, "req_gap", 1.0, 0.0)),
        ("hold_write_sectors", setter(link, "wrt_gap", 1.0, 0.0)),
        ("hold_request_credits", held(fabric.held, "req")),
        ("hold_response_credits", held(fabric.held, "rsp")),
        ("hold_data_credits", held(fabric.held, "dat")),
        ("hold_snoops_in", held(fabric.send_held, "snp")),
        ("hold_responses_in", held(fabric.send_held, "rsp")),
        ("hold_data_in", held(fabric.send_held, "dat")),
    ]


HOLD_CYCLES = 200


@cocotb.test()
async def hold_each_channel(dut):
    """Mixed traffic while each link-side and fabric channel in turn is held for 200 cycles, then let go."""
    env = ClientEnv(dut, SEED + 18)
    await env.start()
    rng = env.rng
    lines = [BASE + 0x6400 + SET_STRIDE * (index % 4) + index // 4 for index in range(96)]
    holds = channel_holds(env)
    fresh = BASE + 0x9000
    for cpu in env.home.cpus:
        env.sched.spawn(env.cpu_agent(cpu, lines, 12 * len(holds) * SCALE, think=(10, 60)))
    for _ in range(SCALE):
        for name, hold in holds:
            hold(True)
            # a burst of snoops and misses, so that held credits fill the client's input buffers
            for line in rng.sample(lines, 24):
                env.home.probe(line, rng.random() < 0.5)
            for _ in range(40):
                fresh += 1
                env.read(fresh, rng.randint(1, 255))
            for cycle in range(2 * HOLD_CYCLES):
                if cycle == HOLD_CYCLES:
                    hold(False)
                    client_cover.event(name)
                if env.link_outstanding() < 32 and rng.random() < 0.3:
                    line = rng.choice(lines)
                    if rng.random() < 0.35:
                        env.write(line, env.random_write(line))
                    else:
                        env.read(line, rng.randint(1, 255))
                await env.cycles(1)
    await env.drain(limit=40000)
    await finish(env, "hold_each_channel")


@cocotb.test()
async def snoops_without_request_credits(dut):
    """With no request credit and misses queued behind it, snoops of held lines and of a queued miss are answered.

    The queued miss is a partial hit. Its line is invalidated and stored by a
    CPU before its RdShared can leave, so the answer must come whole from the
    fill, not partly from the sectors held before.
    """
    env = ClientEnv(dut, SEED + 19, extra_sector_rate=0.0)
    await env.start()
    log = FabricLog(env)
    home = env.home
    warm = [BASE + 0x6800 + index for index in range(16)]
    for line in warm:
        env.read(line, 0xFF)
    await env.drain()
    for line in warm[8:]:
        env.write(line, sector_write(env, full=(2,), partial=(6,)))
    await env.drain()
    in_flight = BASE + 0x6880
    await read_wait(env, in_flight, 0x03)

    env.fabric.held.add("req")
    fresh = [BASE + 0x6900 + index for index in range(12)]
    for line in fresh:
        env.read(line, 0x01)
    # a partial hit whose RdShared cannot leave; the snoop and store below come first
    env.read(in_flight, 0x0F)
    await env.wait_for(lambda: env.fabric.available["req"] == 0, 500, "request credits used up")
    await env.cycles(50)
    sent = len([beat for _, direction, name, beat in log.beats if direction == "out" and name == "req"])

    log.clear()
    done = []
    for line in warm[:8]:
        done.append((line, env.spawn(env.cpu_access(home.cpus[0], line))))
    for line in warm[8:]:
        done.append((line, env.spawn(env.cpu_access(home.cpus[1], line, whole_line(env)))))
    done.append((in_flight, env.spawn(env.cpu_access(home.cpus[1], in_flight, whole_line(env)))))
    for line, event in done:
        await env.wait_event(event, 1500, f"CPU access of line {line:#x} with no request credit at the client")
    client_cover.event("snoop_without_request_credits")
    if any(direction == "out" and name == "req" for _, direction, name, _ in log.beats):
        raise TestbenchError(f"testbench: a request left with no credit ({sent} sent before)")
    if not env.board.outstanding():
        raise TestbenchError("testbench: no miss was waiting for a request credit during the snoops")
    env.fabric.held.discard("req")
    await env.drain()
    for line in warm + fresh + [in_flight]:
        env.read(line, 0xFF)
    await env.drain()
    await finish(env, "snoops_without_request_credits")


@cocotb.test()
async def snoops_against_full_writeback_buffer(dut):
    """Snoops of a line whose WriteBack takes the last of the 32 writeback entries are answered from it.

    Thirty-one WriteBacks of lines in sets 0 to 6 are held at the home. Then,
    one line at a time, a line of set 7 is dirtied, a CPU load or store of it
    is queued at the home, and reads of set 7 evict it into the last entry.
    The snoop must find it there and answer I with its dirty data, and the
    home then drops the WriteBack as stale.
    """
    env = ClientEnv(dut, SEED + 20, extra_sector_rate=0.0)
    await env.start()
    home = env.home
    fillers = [BASE + 0x6C00 + 8 * (index // 7) + index % 7 for index in range(31)]
    for line in fillers:
        env.write(line, env.random_write(line, partial_rate=0.3))
    await env.drain()
    home.wb_hold_lines = set(fillers)
    for index in range(7):
        for other in same_set(BASE + 0x6C00 + index, 12):
            env.read(other + 0x4000, 0x01)
    await env.wait_for(lambda: len(env.fabric.writebacks) == 31, 3000, "31 WriteBacks held at the home")
    # the held WriteBacks keep the home busy, so steps wait for the link side and their own line
    await env.wait_for(lambda: env.link_outstanding() == 0, 3000, "the eviction reads answered")

    snooped = {}

    def observe(direction, name, beat):
        if direction == "in" and name == "snp":
            full = beat.line in env.fabric.writebacks.values() and len(env.fabric.writebacks) == 32
            snooped[beat.txn] = [beat.line, None, full]
        elif direction == "out" and name == "rsp" and beat.op == defs.FAB_SNP_RESP and beat.txn in snooped:
            snooped[beat.txn][1] = beat
    env.fabric.observers.append(observe)

    failures = []
    for index in range(8 * SCALE):
        line = BASE + 0x7007 + 8 * index
        env.write(line, env.random_write(line, partial_rate=0.3))
        await env.wait_for(lambda: env.link_outstanding() == 0, 3000, f"write of line {line:#x}")
        home.serve_delay = 100
        home.wb_hold_lines.add(line)
        snooped.clear()
        written = whole_line(env) if index % 2 else None
        done = env.spawn(env.cpu_access(home.cpus[index % 2], line, written))
        await env.cycles(2)
        for other in same_set(line, 12):
            env.read(other + 0x8000, 0x01)
        await env.wait_event(done, 3000, f"CPU access of line {line:#x}")
        home.serve_delay = 0

        # the stale WriteBack is still held: a read and a write of the line must not use the buffered copy
        env.read(line, 0xFF)
        env.write(line, sector_write(env, full=(6,), partial=(0,)))
        env.read(line, 0xFF)
        await env.cycles(100)
        home.wb_hold_lines.discard(line)
        await env.wait_for(lambda: env.link_outstanding() == 0 and line not in env.fabric.writebacks.values(),
                           3000, f"WbAck of line {line:#x}")
        found = [(txn, response) for txn, (snooped_line, response, full) in snooped.items()
                 if snooped_line == line and full]
        if not found:
            failures.append(f"line {line:#x}: testbench: no snoop of it met the full writeback buffer")
            continue
        for txn, response in found:
            if response is None:
                failures.append(f"line {line:#x}: no SnpResp for snoop txn {txn}")
            elif response.state != I_STATE or not response.data:
                failures.append(f"line {line:#x}: SnpResp state {defs.MOESI_NAMES[response.state]} data "
                                f"{response.data}, expected I with the buffered dirty data")
        client_cover.event("snoop_vs_full_writeback_buffer")
    if home.stats["writebacks_stale"] < 8 * SCALE:
        failures.append(f"{home.stats['writebacks_stale']} WriteBacks were stale at the home, expected {8 * SCALE}")
    home.wb_hold_lines = set()
    await env.drain()
    for failure in failures:
        dut._log.error(failure)
    if failures:
        raise TestbenchError(f"{len(failures)} snoops of buffered lines failed, first: {failures[0]}")
    for line in fillers:
        env.read(line, 0xFF)
    await finish(env, "snoops_against_full_writeback_buffer")


@cocotb.test()
async def empty_writes(dut):
    """WriteSectors with no strobe bit (MASK zero, one empty byte-enable slot) to lines in every state."""
    env = ClientEnv(dut, SEED + 21, extra_sector_rate=0.0)
    await env.start()
    log = FabricLog(env)
    sent = 0
    for index, state in enumerate(("I", "E", "S", "O", "E_low")):
        line = BASE + 0x7800 + index
        await setup_state(env, line, state)
        log.clear()
        env.write(line, {})
        await env.drain()
        sent += len(log.requests(line))
        await read_wait(env, line, 0xFF)
        env.write(line, {})
        env.write(line, sector_write(env, full=(3,), partial=(4,)))
        env.write(line, {})
        env.read(line, 0xFF)
        await env.drain()
        await cpu_step(env, env.home.cpus[1], line)
    dut._log.info(f"{sent} fabric requests for empty writes")
    await finish(env, "empty_writes")


@cocotb.test()
async def random_errors(dut):
    """Mixed traffic with back-pressure while a changing quarter of the lines answers every client request with an error."""
    env = ClientEnv(dut, SEED + 22)
    env.link.dat_ready_rate = 0.7
    env.fabric.hold_rate = 0.2
    env.fabric.send_gap_rate = 0.1
    await env.start()
    rng = env.rng
    lines = [BASE + 0x7C00 + SET_STRIDE * (index % 4) + index // 4 for index in range(96)]
    failing = lines[::4] + lines[1::8]
    for line in failing:
        env.board.error_lines[line] = defs.ERR_DECERR
    for cpu in env.home.cpus:
        env.sched.spawn(env.cpu_agent(cpu, lines, 30 * SCALE))
    for operation in range(400 * SCALE):
        if operation % 100 == 0:
            env.home.fail_lines = {line: defs.ERR_DECERR for line in failing if rng.random() < 0.5}
        await random_operation(env, lines, 40)
    await env.drain(limit=40000)
    env.home.fail_lines = {}
    for line in lines:
        env.read(line, 0xFF)
    await env.drain()
    if not env.board.errors:
        raise TestbenchError("testbench: no request failed")
    await finish(env, "random_errors")


@cocotb.test()
async def busy_sets_and_waiters(dut):
    """Sixteen misses to one set against a slow home, eight reads of one absent line, and snoops of both."""
    env = ClientEnv(dut, SEED + 23, ddr_latency=300, extra_sector_rate=0.0)
    await env.start()
    line = BASE + 0x8000
    crowded = [line + SET_STRIDE * index for index in range(16)]
    for index, other in enumerate(crowded):
        if index % 3 == 2:
            env.write(other, sector_write(env, full=(index % 8,), partial=((index + 3) % 8,)))
        else:
            env.read(other, 1 << (index % 8))
    absent = BASE + 0x8001
    for index in range(8):
        env.read(absent, 0x0F if index % 2 else 0x3C)
    await env.cycles(20)
    env.home.probe(crowded[0], True)
    env.home.probe(absent, False)
    await env.drain(limit=30000)
    env.home.ddr_latency = 20
    for other in crowded + [absent]:
        env.read(other, 0xFF)
    await env.drain()
    await finish(env, "busy_sets_and_waiters")


@cocotb.test()
async def contention(dut):
    """Four CPUs and the GPU contend for 30 lines of three sets, with short think times and back-pressure."""
    env = ClientEnv(dut, SEED + 24, cpu_count=4)
    env.link.dat_ready_rate = 0.7
    env.link.rsp_ready_rate = 0.8
    env.fabric.hold_rate = 0.2
    env.fabric.send_gap_rate = 0.1
    await env.start()
    rng = env.rng
    lines = [BASE + 0x8400 + SET_STRIDE * (index % 10) + index // 10 for index in range(30)]
    for cpu in env.home.cpus:
        env.sched.spawn(env.cpu_agent(cpu, lines, 60 * SCALE, store_rate=0.5, think=(2, 12), evict_rate=0.15))
    for _ in range(500 * SCALE):
        while env.link_outstanding() > 24:
            await env.cycles(1)
        line = rng.choice(lines)
        if rng.random() < 0.4:
            env.write(line, env.random_write(line))
        else:
            env.read(line, rng.randint(1, 255))
        if rng.random() < 0.4:
            await env.cycles(rng.randint(1, 4))
    await env.drain(limit=40000)
    await finish(env, "contention")


@cocotb.test()
async def upgrade_takes_owner_dirty_sectors(dut):
    """An upgrade from S while a CPU holds the line O: the sectors its fill marks dirty stay dirty.

    The client already holds those sectors valid, so the fill does not write
    them, but the previous owner's dirty data now lives only with the client.
    The WriteBack or snoop data that gives the line up must carry them as dirty.
    """
    env = ClientEnv(dut, SEED + 25, extra_sector_rate=0.0)
    await env.start()
    log = FabricLog(env)
    owner, taker = env.home.cpus
    failures = []
    for index in range(4 * SCALE):
        line = BASE + 0x8800 + index
        cpu_sectors = (index % 8, (index + 3) % 8)
        what = f"line {line:#x}, CPU dirty sectors {cpu_sectors}"
        await cpu_step(env, owner, line, sector_write(env, full=cpu_sectors))
        await read_wait(env, line, 0xFF)
        if env.home.client_state(line) != S_STATE or owner.state(line) != O_STATE:
            raise TestbenchError(f"{what}: testbench: client {defs.MOESI_NAMES[env.home.client_state(line)]}, "
                                 f"CPU {defs.MOESI_NAMES[owner.state(line)]}, expected S and O")
        log.clear()
        gpu_sector = (index + 5) % 8
        env.write(line, sector_write(env, full=(gpu_sector,)))
        await env.drain()
        moved = 0
        for _, direction, name, beat in log.beats:
            if direction == "in" and name == "dat" and beat.kind == defs.FAB_DAT_FILL:
                moved |= (beat.dirty & 0xF) << (4 * beat.half)
        if moved != sectors_mask(cpu_sectors):
            raise TestbenchError(f"{what}: testbench: the fill marked {moved:#04x} dirty")
        await read_wait(env, line, 0xFF)
        needed = sectors_mask(cpu_sectors) | (1 << gpu_sector)
        log.clear()
        if index % 2:
            await evict(env, line)
            returned = log.writeback_mask(line)
            source = "WriteBack"
        else:
            await cpu_step(env, taker, line, {})
            returned = 0
            for _, direction, name, beat in log.beats:
                if direction == "out" and name == "dat" and beat.kind == defs.FAB_DAT_SNP and beat.line == line:
                    returned |= ((beat.sectors & beat.dirty) & 0xF) << (4 * beat.half)
            source = "snoop data"
        if needed & ~returned:
            failures.append(f"{what}: {source} gives back {returned:#04x} as dirty, missing {needed & ~returned:#04x}")
        await cpu_step(env, taker, line)
    for failure in failures:
        dut._log.error(failure)
    if failures:
        raise TestbenchError(f"{len(failures)} cases lost dirty sectors, first: {failures[0]}")
    await finish(env, "upgrade_takes_owner_dirty_sectors")


@cocotb.test()
async def error_completions_on_held_lines(dut):
    """Error Comps for requests on lines the client keeps: an upgrade of S, missing sectors of S, writes to O and M.

    Each time the line must stay as it was (same state at the home, held
    sectors still hit, dirty sectors still written back), and every GPU request
    waiting on the Comp fails with its code.
    """
    env = ClientEnv(dut, SEED + 24, extra_sector_rate=0.0)
    await env.start()
    log = FabricLog(env)
    home = env.home
    failures = []

    def fail(line, code):
        home.fail_lines[line] = code
        env.board.error_lines[line] = code

    def expect(what, start, line, reads, writes, code):
        answers = error_answers(env, start, line)
        kinds = [answer[0] for answer in answers]
        if kinds.count("read") != reads or kinds.count("write") != writes:
            failures.append(f"{what}: {kinds.count('read')} ReadError and {kinds.count('write')} failed "
                            f"WriteDone, expected {reads} and {writes}")
        for kind, tag, mask, _, err in answers:
            if err != code:
                failures.append(f"{what}: {kind} tag {tag} mask {mask:#04x} answered with ERR {err}, "
                                f"the Comp had ERR {code}")

    async def kept(what, line, mask, state):
        """The held sectors still hit and the home still sees the client in `state`."""
        if home.client_state(line) != state:
            failures.append(f"{what}: the home has the client in {defs.MOESI_NAMES[home.client_state(line)]}, "
                            f"expected {defs.MOESI_NAMES[state]}")
        log.clear()
        await read_wait(env, line, mask)
        if log.requests(line):
            failures.append(f"{what}: a read of the held sectors {mask:#04x} sent a request")

    def comp_acked(what, line):
        """Every request of the line sent since the log was cleared has its CompAck."""
        acked = {beat.txn for _, direction, name, beat in log.beats
                 if direction == "out" and name == "rsp" and beat.op == defs.FAB_COMP_ACK}
        requests = log.requests(line)
        if not requests:
            failures.append(f"{what}: no request sent")
        for beat in requests:
            if beat.txn not in acked:
                failures.append(f"{what}: no CompAck for txn {beat.txn:#x} after its error Comp")

    line = BASE + 0x7400
    for _ in range(SCALE):
        # upgrade of a line held S in full: RdUnique with mask zero
        what = f"whole-sector write to line {line:#x} held S"
        await setup_state(env, line, "S")
        fail(line, WRITE_FAILURE)
        log.clear()
        start = len(env.board.errors)
        env.write(line, sector_write(env, full=(0, 3)))
        await env.drain()
        requests = log.requests(line)
        if [(beat.op, beat.mask) for beat in requests] != [(defs.FAB_RD_UNIQUE, 0)]:
            failures.append(f"{what}: requests {[(beat.op, hex(beat.mask)) for beat in requests]}, "
                            f"expected one RdUnique with mask 0")
        comp_acked(what, line)
        expect(what, start, line, 0, 1, WRITE_FAILURE)
        home.fail_lines.pop(line)
        await kept(what, line, 0xFF, S_STATE)
        if home.cpus[0].state(line) != S_STATE:
            failures.append(f"{what}: the CPU's S copy was taken")
        client_cover.event("error_leaves_line")
        line += 1

        # missing sectors of a line held S with sectors 0 to 3, with a second read attached
        what = f"reads of the missing sectors of line {line:#x} held S with 0x0f"
        await setup_state(env, line, "S_low")
        fail(line, READ_FAILURE)
        log.clear()
        start = len(env.board.errors)
        env.read(line, 0xF0)
        env.read(line, 0x30)
        await env.drain()
        comp_acked(what, line)
        expect(what, start, line, 2, 0, READ_FAILURE)
        home.fail_lines.pop(line)
        await kept(what, line, 0x0F, S_STATE)
        await read_wait(env, line, 0xFF)
        line += 1

        # a partial write to a line held O: its dirty sector stays and is written back
        what = f"partial write to line {line:#x} held O"
        await setup_state(env, line, "O")
        fail(line, WRITE_FAILURE)
        log.clear()
        start = len(env.board.errors)
        env.write(line, sector_write(env, partial=(1, 5)))
        await env.drain()
        comp_acked(what, line)
        expect(what, start, line, 0, 1, WRITE_FAILURE)
        home.fail_lines.pop(line)
        await kept(what, line, 0xFF, O_STATE)
        log.clear()
        await evict(env, line)
        if not log.writeback_mask(line) & 0x02:
            failures.append(f"{what}: WriteBack mask {log.writeback_mask(line):#04x} lost dirty sector 1")
        line += 1

        # a partial write of a missing sector of a line held M
        what = f"partial write of sector 7 of line {line:#x} held M with 0x4f"
        await read_wait(env, line, 0x0F)
        env.write(line, sector_write(env, full=(6,)))
        await env.drain()
        fail(line, WRITE_FAILURE)
        log.clear()
        start = len(env.board.errors)
        env.write(line, sector_write(env, partial=(7,)))
        await env.drain()
        comp_acked(what, line)
        expect(what, start, line, 0, 1, WRITE_FAILURE)
        home.fail_lines.pop(line)
        # the write hit that made the line M sent nothing, so the home still has it E
        await kept(what, line, 0x4F, E_STATE)
        log.clear()
        await evict(env, line)
        if log.writeback_mask(line) != 0x40:
            failures.append(f"{what}: WriteBack mask {log.writeback_mask(line):#04x}, expected 0x40")
        await cpu_step(env, home.cpus[1], line)
        line += 1

    for failure in failures:
        dut._log.error(failure)
    if failures:
        raise TestbenchError(f"{len(failures)} error cases failed, first: {failures[0]}")
    await finish(env, "error_completions_on_held_lines")


SNOOP_DATA_HOLD = 120


@cocotb.test()
async def snoop_data_waits_for_data_credits(dut):
    """With no data credit from the home, snoop data offered on m_cdat waits there unchanged.

    Sixteen lines are held M with every sector dirty. CPU loads and stores
    snoop twelve of them while the home returns no data credit for 120 cycles,
    and reads of the other lines' sets evict them behind the snoops. Every
    beat must then arrive, the CPU loads see the GPU's writes, and the GPU
    reads see the CPU's stores.
    """
    env = ClientEnv(dut, SEED + 25, extra_sector_rate=0.0)
    await env.start()
    home = env.home
    lines = [BASE + 0x7800 + index for index in range(16)]
    for line in lines:
        env.write(line, whole_line(env))
    await env.drain()

    env.fabric.held.add("dat")
    done = []
    for index, line in enumerate(lines[:12]):
        written = whole_line(env) if index % 3 == 0 else None
        done.append((line, env.spawn(env.cpu_access(home.cpus[index % 2], line, written))))
    await env.cycles(20)
    for line in lines[12:]:
        for other in same_set(line, 10):
            env.read(other + 0x4000, 0x01)
    await env.cycles(SNOOP_DATA_HOLD)
    waited = env.data_out.longest.get("snoop", 0)
    env.fabric.held.discard("dat")
    for line, event in done:
        await env.wait_event(event, 3000, f"CPU access of line {line:#x}")
    await env.drain()
    if waited < SNOOP_DATA_HOLD // 2:
        raise TestbenchError(f"testbench: a snoop data beat waited at most {waited} cycles on m_cdat")
    for line in lines:
        env.read(line, 0xFF)
    await env.drain()
    dut._log.info(f"m_cdat waits by kind {env.data_out.waits}, longest {env.data_out.longest}")
    await finish(env, "snoop_data_waits_for_data_credits")


SECTOR_VALUE_MASK = (1 << 128) - 1

# Release of the held data credits, in cycles after the home's snoops are due
SENDER_RELEASE_OFFSETS = list(range(-2, 10))
SENDER_SNOOP_DELAY = 150


@cocotb.test()
async def writeback_data_meets_snoops(dut):
    """Snoops of buffered lines read the writeback buffer while its WriteBack data is still to be sent.

    Eight dirty lines fill one set. The home queues a snoop of each, due 150
    cycles later, and then reads of eight new lines of the set push all eight
    into the writeback buffer. The home returns two data credits only, and
    holds the rest until a few cycles around the snoops, so the WriteBack
    data drains while the snoops read the same buffer. Each snoop must be
    answered I with the buffered dirty sectors, equal to the WriteBack's own
    data, and the WriteBack is then stale.
    """
    env = ClientEnv(dut, SEED + 26, extra_sector_rate=0.0)
    env.fabric.initial["dat"] = 2
    await env.start()
    home = env.home
    writebacks = {}
    writeback_data = {}
    log_lines = set()
    snoops = {}
    snoop_data = {}

    def observe(direction, name, beat):
        if direction == "in" and name == "snp":
            snoops[beat.txn] = [beat.line, None]
        elif direction == "out" and name == "req" and beat.op == defs.FAB_RD_SHARED:
            log_lines.add(beat.line)
        elif direction == "out" and name == "req" and beat.op == defs.FAB_WRITE_BACK:
            writebacks[beat.line] = (beat.txn, beat.mask)
            writeback_data[beat.txn] = {}
        elif direction == "out" and name == "rsp" and beat.op == defs.FAB_SNP_RESP and beat.txn in snoops:
            snoops[beat.txn][1] = beat
        elif direction == "out" and name == "dat":
            sectors = {4 * beat.half + index: (beat.data >> (128 * index)) & SECTOR_VALUE_MASK
                       for index in range(4) if (beat.sectors >> index) & 1}
            if beat.kind == defs.FAB_DAT_WRITE_BACK:
                writeback_data.setdefault(beat.txn, {}).update(sectors)
            elif beat.kind == defs.FAB_DAT_SNP:
                snoop_data.setdefault(beat.txn, {}).update(sectors)
    env.fabric.observers.append(observe)

    failures = []
    for round_index, offset in enumerate(SENDER_RELEASE_OFFSETS * SCALE):
        first = BASE + 0x7C00 + 0x400 * round_index + round_index % 8
        victims = [first + SET_STRIDE * index for index in range(8)]
        for line in victims:
            env.write(line, whole_line(env))
        await env.drain()
        writebacks.clear()
        snoops.clear()
        snoop_data.clear()

        env.fabric.held.add("dat")
        home.serve_delay = SENDER_SNOOP_DELAY
        due = env.cycle + SENDER_SNOOP_DELAY
        probes = [home.probe(line, index % 2 == 0) for index, line in enumerate(victims)]
        fresh = same_set(first + 0x200, 8)
        for other in fresh:
            env.read(other, 0x01)
        # each read takes a way of a dirty victim, which moves to the writeback buffer
        await env.wait_for(lambda: all(line in log_lines for line in fresh), SENDER_SNOOP_DELAY - 20,
                           f"round {round_index}: reads of eight new lines of the set")
        await env.wait_for(lambda: env.cycle >= due + offset, SENDER_SNOOP_DELAY + 20, "release cycle")
        env.fabric.held.discard("dat")
        for index, probe in enumerate(probes):
            await env.wait_event(probe, 3000, f"round {round_index}: snoop of line {victims[index]:#x}")
        home.serve_delay = 0
        await env.drain()

        for line in victims:
            what = f"round {round_index} (release {offset:+d}), line {line:#x}"
            found = [(txn, response) for txn, (snooped, response) in snoops.items() if snooped == line]
            if not found:
                failures.append(f"{what}: no snoop reached the client")
                continue
            if line not in writebacks:
                failures.append(f"{what}: no WriteBack of the evicted line")
                continue
            txn, response = found[0]
            wb_txn, wb_mask = writebacks[line]
            if response is None or response.state != I_STATE or not response.data:
                failures.append(f"{what}: SnpResp {response}, expected state I with the buffered data")
                continue
            data = snoop_data.get(txn, {})
            if sectors_mask(data) != wb_mask:
                failures.append(f"{what}: snoop data sectors {sectors_mask(data):#04x}, "
                                f"the WriteBack's mask {wb_mask:#04x}")
            elif data != writeback_data.get(wb_txn):
                wrong = sorted(sector for sector in data if data[sector] != writeback_data[wb_txn].get(sector))
                failures.append(f"{what}: snoop data differs from the WriteBack data in sectors {wrong}")
    if home.stats["writebacks_stale"] < 8 * len(SENDER_RELEASE_OFFSETS) * SCALE:
        failures.append(f"{home.stats['writebacks_stale']} WriteBacks were stale at the home, "
                        f"expected {8 * len(SENDER_RELEASE_OFFSETS) * SCALE}")
    for failure in failures:
        dut._log.error(failure)
    if failures:
        raise TestbenchError(f"{len(failures)} snoops of buffered lines failed, first: {failures[0]}")
    dut._log.info(f"m_cdat waits by kind {env.data_out.waits}, longest {env.data_out.longest}")
    await finish(env, "writeback_data_meets_snoops")


HIT_STREAM_CYCLES = 120


@cocotb.test()
async def read_hits_hold_fills(dut):
    """A stream of low-half read hits keeps fill beats of that half off the data banks.

    Each hit reads banks 0 to 3 in stage 2, where a fill lane would write them,
    so half-0 fill beats wait, the fabric port's data buffer fills and the home
    runs out of data credits. Once the stream ends every miss completes.
    """
    env = ClientEnv(dut, SEED + 31, extra_sector_rate=0.0)
    await env.start()
    hits = [BASE + 0xA000 + index for index in range(4)]
    for line in hits:
        env.read(line, 0xFF)
    await env.drain()
    misses = [BASE + 0xA100 + index for index in range(24)]
    for line in misses:
        env.read(line, 0xFF)
    for cycle in range(HIT_STREAM_CYCLES):
        if env.link_outstanding() < 64:
            env.read(hits[cycle % len(hits)], 0x0F, hit_candidate=True)
        await env.cycles(1)
    await env.drain()
    await finish(env, "read_hits_hold_fills")


@cocotb.test()
async def responses_with_acks_and_answers_held(dut):
    """48 reads and 48 partial writes miss while the home returns no response credit to the agent and the
    link side takes no answer, so CompAcks and answers cannot leave while the home sends Comps at full
    rate. Once credits and answers flow again every miss completes and every read returns the latest
    bytes. The deepest use of the fabric port's response buffer is logged."""
    env = ClientEnv(dut, SEED + 37, ddr_latency=4, extra_sector_rate=0.0)
    await env.start()
    env.watchdog = 20000
    env.fabric.held.add("rsp")
    env.link.rsp_ready_rate = 0.0
    env.link.dat_hold = True
    reads = [BASE + 0xB000 + index for index in range(48)]
    writes = [BASE + 0xB100 + index for index in range(48)]
    for read_line, write_line in zip(reads, writes):
        env.read(read_line, 0xFF)
        env.write(write_line, env.random_write(write_line))
    await env.cycles(2000)
    deepest = env.fabric.deepest["rsp"]
    waits = env.data_out.response_waits
    env.fabric.held.discard("rsp")
    env.link.rsp_ready_rate = 1.0
    env.link.dat_hold = False
    await env.drain()
    for line in reads + writes:
        env.read(line, 0xFF)
    await env.drain()
    dut._log.info(f"at most {deepest} responses waited in the fabric port, s_crsp waited {waits} cycles")
    await finish(env, "responses_with_acks_and_answers_held")


@cocotb.test()
async def hit_counter_counts_writes(dut):
    """The hit counter moves once for every ReadSectors and WriteSectors that hits.

    Four lines of one set are made M and then read and written by hits, whole
    sectors and parts of sectors back to back. Then writes to those lines
    take turns with writes to two lines of the set that miss, so that writes
    wait for a miss of their line or go round again before they hit. Every
    write then counts once, as a hit or as a miss.
    """
    env = ClientEnv(dut, SEED + 40, extra_sector_rate=0.0)
    await env.start()
    counts = {"hit": 0, "miss": 0}

    def watch(env):
        counts["hit"] += value_of(dut.stat_hit)
        counts["miss"] += value_of(dut.stat_miss)

    env.hooks.append(watch)
    owned = [BASE + 0xC000 + SET_STRIDE * index for index in range(4)]
    for line in owned:
        env.write(line, whole_line(env))
    await env.drain()

    before = dict(counts)
    requests = 96
    for index in range(requests):
        line = owned[index % len(owned)]
        sector = (index // len(owned)) % 8
        if index % 3 == 0:
            env.read(line, 1 << sector, hit_candidate=True)
        else:
            length = 16 if index % 3 == 1 else 5
            env.write(line, {16 * sector + offset: env.rng.getrandbits(8) for offset in range(length)})
    await env.drain()
    hits = counts["hit"] - before["hit"]
    misses = counts["miss"] - before["miss"]
    dut._log.info(f"{requests} hits to owned lines counted {hits} hits and {misses} misses")
    if hits != requests or misses != 0:
        raise TestbenchError(f"{requests} hits counted as {hits} hits and {misses} misses")

    before = dict(counts)
    missing = [BASE + 0xC000 + SET_STRIDE * (4 + index) for index in range(2)]
    lines = owned + missing
    writes = 72
    for index in range(writes):
        sector = index % 8
        env.write(lines[index % len(lines)], {16 * sector + offset: env.rng.getrandbits(8) for offset in range(16)})
    await env.drain()
    hits = counts["hit"] - before["hit"]
    misses = counts["miss"] - before["miss"]
    env.hooks.remove(watch)
    dut._log.info(f"{writes} writes, some behind misses of their line, counted {hits} hits and {misses} misses")
    if hits + misses != writes or misses < len(missing):
        raise TestbenchError(f"{writes} writes counted as {hits} hits and {misses} misses")
    await finish(env, "hit_counter_counts_writes")


@cocotb.test()
async def cover_points(dut):
    """Every event bin of the client group was hit by the tests before this one."""
    hits = client_cover.coverage_db["client.event"].detailed_coverage
    missing = [name for name in client_cover.GROUP_EVENTS if not hits.get(name)]
    dut._log.info("client.event: " + ", ".join(f"{name} {count}" for name, count in hits.items()))
    if missing:
        raise TestbenchError(f"event bins not hit: {', '.join(missing)}")
