"""Client tests: hits, misses, writes, snoops against misses and writebacks, full queues and reset."""

import os

import cocotb

import client_cover
from client_env import ClientEnv, TestbenchError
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
    for _ in range(150 * SCALE):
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


async def random_mixed(env, name, operations, lines, cpu_operations):
    rng = env.rng
    for cpu in env.home.cpus:
        env.sched.spawn(env.cpu_agent(cpu, lines, cpu_operations))
    for _ in range(operations):
        while env.link_outstanding() > 48:
            await env.cycles(1)
        line = rng.choice(lines)
        if rng.random() < 0.35:
            env.write(line, env.random_write(line))
        else:
            env.read(line, rng.randint(1, 255))
        if rng.random() < 0.3:
            await env.cycles(rng.randint(1, 6))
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
