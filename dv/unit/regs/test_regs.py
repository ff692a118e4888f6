"""Agent register block tests on a device and a host instance."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import regs_cover
from regs_env import DENSE, IDLE, SATURATED, SPARSE, Profile, RegsEnv, quiet
from regs_map import H
from regs_model import LOG_CLASSES, WORD_MASK

BOTH_EVENTS = H.CNT_SNAPSHOT | H.CNT_CLEAR


def as_int(data):
    return int.from_bytes(data, "little")


async def both(env, make):
    """Run one coroutine per instance and wait for both."""
    tasks = [cocotb.start_soon(make(side)) for side in env]
    for task in tasks:
        await task


def random_data():
    return random.choice((0, 0xFFFF_FFFF, random.getrandbits(32), random.getrandbits(3), random.getrandbits(5)))


async def random_accesses(side, count, offsets=None, write_share=0.4, gap=3):
    """Random reads and writes, each checked by the scoreboard."""
    for _ in range(count):
        if offsets:
            address = random.choice(offsets)
        else:
            address = random.choice(side.map.defined + random.sample(side.map.undefined, 2))
        if random.random() < write_share:
            await side.write(address, random_data())
        else:
            await side.read(address)
        for _ in range(random.randint(0, gap)):
            await RisingEdge(side.dut.clk)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def reset_values(dut):
    """Every defined register after reset, with the inputs idle."""
    env = RegsEnv(dut)
    env.set_profile(IDLE)
    await env.start()

    async def check(side):
        for address in side.map.defined:
            await side.read(address)
        assert as_int(await side.apb.read(H.REG_ID)) == side.model.id_value
        assert as_int(await side.apb.read(H.REG_VERSION)) == H.VERSION_1_0
    await both(env, check)
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def control_and_enable(dut):
    """CONTROL and IRQ_ENABLE written with random words and read back, cfg_granule checked every cycle."""
    env = RegsEnv(dut)
    env.set_profile(IDLE)
    await env.start()
    await both(env, lambda side: random_accesses(side, 150, [H.REG_CONTROL, H.REG_IRQ_ENABLE], 0.5))
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def status_follows_inputs(dut):
    """STATUS read while link_up, filter_trusted and ring_busy toggle."""
    env = RegsEnv(dut)
    await env.start()
    env.set_profile(SPARSE)
    await both(env, lambda side: random_accesses(side, 100, [H.REG_STATUS], 0.0, gap=6))
    env.set_profile(DENSE)
    await both(env, lambda side: random_accesses(side, 100, [H.REG_STATUS], 0.0, gap=2))
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def interrupts(dut):
    """Events set IRQ_STATUS, writes of ones clear it, and irq follows the enabled bits."""
    env = RegsEnv(dut)
    await env.start()
    offsets = [H.REG_IRQ_STATUS, H.REG_IRQ_ENABLE, H.REG_ERROR_LOG]
    for profile in (SPARSE, DENSE, SATURATED, SPARSE):
        env.set_profile(profile)
        await both(env, lambda side: random_accesses(side, 120, offsets, 0.6, gap=4))
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def error_log(dut):
    """ERROR_LOG keeps the first code until PROTOCOL_ERROR is cleared, and an error in the clearing cycle is logged."""
    env = RegsEnv(dut)
    await env.start()

    async def run(side):
        for _ in range(80):
            await side.read(H.REG_ERROR_LOG)
            await side.write(H.REG_IRQ_STATUS, random.choice((0x4, 0x7, 0x3, 0x7F)))
            await side.read(H.REG_ERROR_LOG)
            await side.read(H.REG_IRQ_STATUS)
            for _ in range(random.randint(0, 12)):
                await RisingEdge(side.dut.clk)
    for profile in (SPARSE, DENSE, SATURATED):
        env.set_profile(profile)
        await both(env, run)
    env.finish()


async def pulse(side, values, in_access=False):
    """Drive the named inputs for one cycle from the next edge on."""
    await RisingEdge(side.dut.clk)
    side.drive({**quiet(side.held), **values})
    if in_access:
        await ReadOnly()
        assert int(side.signal("apb_psel").value) and int(side.signal("apb_penable").value), "pulse missed the access cycle"
    await RisingEdge(side.dut.clk)
    side.drive(quiet(side.held))


async def set_levels(side, values):
    """Change level inputs from the next edge on."""
    await RisingEdge(side.dut.clk)
    side.drive({**side.held, **values})


async def write_with_events(side, address, data, values):
    """Write data to address with the given inputs pulsed in the write's access cycle."""
    await FallingEdge(side.dut.clk)
    side.apb.write_nowait(address, data)
    await RisingEdge(side.dut.clk)
    await pulse(side, values, in_access=True)
    await side.apb.wait()


async def clear_with_events(side, mask, values):
    await write_with_events(side, H.REG_IRQ_STATUS, mask, values)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def error_log_directed(dut):
    """Two short cases: ERROR_LOG after a clear with no new error, and an error in the clearing cycle."""
    env = RegsEnv(dut)
    env.stimulus_on = False
    await env.start()
    results = {}

    async def run(side):
        await pulse(side, {"evt_protocol_count": 1, "evt_protocol_code": H.ERR_POISON})
        await env.cycles(2)
        logged = as_int(await side.apb.read(H.REG_ERROR_LOG))
        await side.apb.write(H.REG_IRQ_STATUS, H.IRQ_PROTOCOL_ERROR)
        after_clear = as_int(await side.apb.read(H.REG_ERROR_LOG))

        await pulse(side, {"evt_protocol_count": 1, "evt_protocol_code": H.ERR_SLVERR})
        await clear_with_events(side, H.IRQ_PROTOCOL_ERROR, {"evt_protocol_count": 1, "evt_protocol_code": H.ERR_LINK})
        await env.cycles(2)
        status = as_int(await side.apb.read(H.REG_IRQ_STATUS))
        clearing_cycle = as_int(await side.apb.read(H.REG_ERROR_LOG))
        results[side.prefix] = (logged, after_clear, status, clearing_cycle)
    await both(env, run)

    problems = []
    for prefix, (logged, after_clear, status, clearing_cycle) in results.items():
        if logged != H.ERR_POISON:
            problems.append(f"{prefix}: POISON logged, ERROR_LOG reads {logged}")
        if after_clear != H.ERR_OK:
            problems.append(f"{prefix}: PROTOCOL_ERROR cleared with no error since, ERROR_LOG reads {after_clear}, expected 0")
        if not status & H.IRQ_PROTOCOL_ERROR:
            problems.append(f"{prefix}: error in the clearing cycle, PROTOCOL_ERROR not set (IRQ_STATUS {status:#x})")
        if clearing_cycle != H.ERR_LINK:
            problems.append(f"{prefix}: error LINK in the clearing cycle, ERROR_LOG reads {clearing_cycle}, expected {H.ERR_LINK}")
    assert not problems, "; ".join(problems)
    env.finish()


IRQ_SOURCES = (
    ("evt_link_down", H.IRQ_LINK_DOWN),
    ("stat_crc_error", H.IRQ_LINK_ERROR),
    ("evt_protocol_count", H.IRQ_PROTOCOL_ERROR),
    ("evt_ring_complete", H.IRQ_RING_COMPLETE),
    ("evt_ring_error", H.IRQ_RING_ERROR),
    ("evt_memory_error", H.IRQ_MEMORY_ERROR),
    ("evt_poison_error", H.IRQ_POISON),
)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def clear_in_event_cycle(dut):
    """Each IRQ_STATUS bit of the build cleared in the cycle its event arrives stays set, and irq stays high;
    the other build's events set nothing."""
    env = RegsEnv(dut)
    env.stimulus_on = False
    await env.start()

    async def run(side):
        mask = side.map.irq_mask
        await side.apb.write(H.REG_IRQ_ENABLE, 0x7F)
        assert as_int(await side.apb.read(H.REG_IRQ_ENABLE)) == mask
        for name, bit in IRQ_SOURCES:
            await pulse(side, {name: 1, "evt_protocol_code": H.ERR_DECERR})
            await clear_with_events(side, 0x7F, {name: 1, "evt_protocol_code": H.ERR_DECERR})
            status = as_int(await side.apb.read(H.REG_IRQ_STATUS))
            expected = bit & mask
            assert status == expected, f"{side.prefix}: {name} in the clearing cycle, IRQ_STATUS {status:#x}, expected {expected:#x}"
            assert int(side.signal("irq").value) == int(bool(expected))
            await side.apb.write(H.REG_IRQ_STATUS, 0x7F)
            await side.apb.write(H.REG_IRQ_STATUS, 0x7F)
            assert as_int(await side.apb.read(H.REG_IRQ_STATUS)) == 0
    await both(env, run)
    env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def counters(dut):
    """Every counter and gauge of both builds follows its random input stream, read while it counts,
    and each counter equals the events driven once the streams stop."""
    env = RegsEnv(dut)
    await env.start()
    for profile in (SPARSE, DENSE, SATURATED, IDLE, DENSE):
        env.set_profile(profile)
        await both(env, lambda side: random_accesses(side, 80, side.map.statistics(), 0.1, gap=5))

    # Stop the streams and the cycle count, and compare with the events driven since reset
    env.set_profile(IDLE)
    await RisingEdge(dut.clk)
    for side in env:
        side.drive({**side.held, "link_up": 0})
    await env.cycles(4)

    async def final(side):
        for offset, (name, source) in side.map.counters.items():
            value = as_int(await side.read(offset))
            expected = side.totals[source] & WORD_MASK
            assert value == expected, f"{side.prefix} {name} {value}, {expected} events driven"
            assert value == side.model.counters[offset]
        assert side.model.counters[H.REG_CNT_SLOTS_TX] > 1000
    await both(env, final)
    env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def snapshot_and_clear(dut):
    """Snapshots with clears split the event streams into intervals whose shadows add up to every event
    driven, and random snapshots, clears and shadow reads match the model."""
    env = RegsEnv(dut)
    await env.start()
    sums = {side.prefix: dict.fromkeys(side.map.counters, 0) for side in env}

    async def interval(side):
        await side.write(H.REG_CNT_CONTROL, BOTH_EVENTS)
        shadows = {}
        for offset in side.map.statistics():
            shadows[offset] = as_int(await side.read(offset + H.REG_SNAPSHOT_OFFSET))
        for offset in side.map.counters:
            sums[side.prefix][offset] += shadows[offset]
        if side.device:
            assert shadows[H.REG_FILTER_HIGH] >= shadows[H.REG_FILTER_VALID], (
                f"FILTER_HIGH shadow {shadows[H.REG_FILTER_HIGH]} below FILTER_VALID {shadows[H.REG_FILTER_VALID]}")

    for _ in range(12):
        env.set_profile(random.choice((SPARSE, DENSE, SATURATED)))
        await env.cycles(random.randint(1, 60))
        await both(env, interval)
    env.set_profile(IDLE)
    await RisingEdge(dut.clk)
    for side in env:
        side.drive({**side.held, "link_up": 0})
    await env.cycles(4)
    await both(env, interval)

    for side in env:
        for offset, (name, source) in side.map.counters.items():
            expected = side.totals[source] & WORD_MASK
            assert sums[side.prefix][offset] == expected, (
                f"{side.prefix} {name}: shadows add up to {sums[side.prefix][offset]}, {expected} events driven")

    # Random snapshots and clears among counter, gauge and shadow reads
    async def mixed(side):
        offsets = side.map.statistics()
        offsets += [offset + H.REG_SNAPSHOT_OFFSET for offset in offsets]
        for _ in range(150):
            if random.random() < 0.15:
                await side.write(H.REG_CNT_CONTROL, random.choice((H.CNT_SNAPSHOT, H.CNT_CLEAR, BOTH_EVENTS)))
            else:
                await side.read(random.choice(offsets))
    for profile in (DENSE, SATURATED, SPARSE):
        env.set_profile(profile)
        await both(env, mixed)
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def filter_high_mark(dut):
    """FILTER_HIGH keeps the highest FILTER_VALID, restarts from the present value at a clear,
    and never reads below FILTER_VALID."""
    env = RegsEnv(dut)
    env.stimulus_on = False
    await env.start()
    side = env.sides["dev"]

    async def set_valid(count):
        await pulse(side, {"filter_valid_count": count})
        await env.cycles(2)

    for count in (5, 900, 20):
        await set_valid(count)
    valid = as_int(await side.read(H.REG_FILTER_VALID))
    high = as_int(await side.read(H.REG_FILTER_HIGH))
    assert (valid, high) == (20, 900), f"FILTER_VALID {valid} FILTER_HIGH {high}, expected 20 and 900"
    await side.write(H.REG_CNT_CONTROL, H.CNT_CLEAR)
    high = as_int(await side.read(H.REG_FILTER_HIGH))
    assert high == 20, f"FILTER_HIGH {high} after a clear, expected the present 20"
    await set_valid(8192)
    await set_valid(0)
    high = as_int(await side.read(H.REG_FILTER_HIGH))
    assert high == 8192, f"FILTER_HIGH {high}, expected 8192"

    env.stimulus_on = True
    env.set_profile(Profile(gauge_step=0.5))
    for _ in range(150):
        if random.random() < 0.2:
            await side.write(H.REG_CNT_CONTROL, random.choice((H.CNT_CLEAR, BOTH_EVENTS)))
        await side.read(random.choice((H.REG_FILTER_VALID, H.REG_FILTER_HIGH)))
    env.finish()


def log_inputs(log_class, code, addr):
    """Inputs that report one error of a class, and the code and address its log keeps."""
    name, valid, code_input, addr_input = LOG_CLASSES[log_class]
    values = {valid: 1}
    if isinstance(code_input, str):
        values[code_input] = code
    else:
        code = code_input
    addr_width = {"link": 8, "ring": 16}.get(name, 45)
    addr &= (1 << addr_width) - 1
    values[addr_input] = addr
    return values, code, addr


async def read_log(side, log_class):
    base = H.log_code(log_class)
    return [as_int(await side.read(base + 4 * step)) for step in range(4)]


def log_words(code, addr, count, valid=True):
    return [(H.LOG_CODE_VALID if valid else 0) | code, addr & WORD_MASK, addr >> 32, count]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def error_logs_directed(dut):
    """Each class keeps its first error and counts the later ones, a write to CODE clears it,
    and an error in the clearing cycle becomes the new first error."""
    env = RegsEnv(dut)
    env.stimulus_on = False
    await env.start()

    async def run(side):
        for log_class in side.map.log_classes:
            name = LOG_CLASSES[log_class][0]
            first, code, addr = log_inputs(log_class, H.ERR_DECERR, 0x1_2345_6789_ABCD)
            await pulse(side, first)
            for later in range(3):
                values, _, _ = log_inputs(log_class, H.ERR_SLVERR, random.getrandbits(45))
                await pulse(side, values)
            words = await read_log(side, log_class)
            assert words == log_words(code, addr, 3), f"{side.prefix} {name} log {[hex(word) for word in words]}"

            values, code, addr = log_inputs(log_class, H.ERR_PROTOCOL, 0x0_0000_0042_0000 + log_class)
            await write_with_events(side, H.log_code(log_class), 0, values)
            words = await read_log(side, log_class)
            assert words == log_words(code, addr, 0), f"{side.prefix} {name} log after a clear with an error: {words}"

            await side.write(H.log_code(log_class), 0)
            words = await read_log(side, log_class)
            assert words == [0, 0, 0, 0], f"{side.prefix} {name} log after a clear: {words}"

        # The other build's classes are undefined
        other = [log_class for log_class in LOG_CLASSES if log_class not in side.map.log_classes]
        for log_class in other:
            await side.read(H.log_code(log_class))
    await both(env, run)
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def error_logs_count_every_error(dut):
    """Protocol errors reported together in one cycle each count: into an empty log, into a valid
    one and in the cycle of a write to CODE."""
    env = RegsEnv(dut)
    env.stimulus_on = False
    await env.start()

    async def run(side):
        log_class = H.LOG_PROTOCOL
        values, code, addr = log_inputs(log_class, H.ERR_PROTOCOL, 0x0_1357_9BDF_0246)
        await pulse(side, {**values, "evt_protocol_count": 3})
        words = await read_log(side, log_class)
        assert words == log_words(code, addr, 2), f"{side.prefix} three errors into an empty log: {words}"

        later, _, _ = log_inputs(log_class, H.ERR_SLVERR, 0x42)
        await pulse(side, {**later, "evt_protocol_count": 5})
        await pulse(side, {**later, "evt_protocol_count": 1})
        words = await read_log(side, log_class)
        assert words == log_words(code, addr, 8), f"{side.prefix} six more errors: {words}"

        values, code, addr = log_inputs(log_class, H.ERR_DECERR, 0x1_0000_0000_0777)
        await write_with_events(side, H.log_code(log_class), 0, {**values, "evt_protocol_count": 4})
        words = await read_log(side, log_class)
        assert words == log_words(code, addr, 3), f"{side.prefix} four errors in the clearing cycle: {words}"

        await side.write(H.log_code(log_class), 0)
        words = await read_log(side, log_class)
        assert words == [0, 0, 0, 0], f"{side.prefix} protocol log after a clear: {words}"
    await both(env, run)
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def error_logs(dut):
    """Every log register of both builds read and cleared at random under random error streams."""
    env = RegsEnv(dut)
    await env.start()

    async def run(side):
        offsets = [H.log_code(log_class) + 4 * step for log_class in side.map.log_classes for step in range(4)]
        codes = [H.log_code(log_class) for log_class in side.map.log_classes]
        for _ in range(160):
            if random.random() < 0.2:
                await side.write(random.choice(codes), random_data())
            else:
                await side.read(random.choice(offsets))
    for profile in (SPARSE, DENSE, SATURATED, Profile(errors=0.05)):
        env.set_profile(profile)
        await both(env, run)
    env.finish()


RING_OFFSETS = (H.REG_RING_BASE_LO, H.REG_RING_BASE_HI, H.REG_RING_SIZE, H.REG_RING_TAIL, H.REG_RING_HEAD,
                H.REG_RING_DONE, H.REG_RING_CONTROL, H.REG_RING_ERROR)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def ring_directed(dut):
    """Ring base and size written only while idle, tail kept below the size, RESTART and the
    ring error, and the ring offsets undefined on the host."""
    env = RegsEnv(dut)
    env.stimulus_on = False
    await env.start()
    side = env.sides["dev"]
    pulses = {"ring_clear": 0, "ring_restart": 0}

    async def count_pulses():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in pulses:
                pulses[name] += int(side.signal(name).value)
    cocotb.start_soon(count_pulses())

    async def read(offset):
        return as_int(await side.read(offset))

    assert await read(H.REG_RING_SIZE) == H.RING_SIZE_MIN
    await side.write(H.REG_RING_SIZE, 4)
    await side.write(H.REG_RING_TAIL, 0x13)
    assert (await read(H.REG_RING_SIZE), await read(H.REG_RING_TAIL)) == (4, 0x3)
    assert pulses["ring_clear"] == 1

    await side.write(H.REG_RING_BASE_LO, 0x1234_5678)
    await side.write(H.REG_RING_BASE_HI, 0xFFF_FFFF)
    assert await read(H.REG_RING_BASE_LO) == 0x1234_5640
    assert await read(H.REG_RING_BASE_HI) == 0xF_FFFF
    assert int(side.signal("cfg_ring_base").value) == 0xF_FFFF_1234_5640
    assert pulses["ring_clear"] == 3

    # Enabled or busy: base and size writes change nothing
    await side.write(H.REG_RING_TAIL, 0x5)
    await side.write(H.REG_RING_CONTROL, H.RING_ENABLE)
    await side.write(H.REG_RING_BASE_LO, 0x40)
    await side.write(H.REG_RING_SIZE, 9)
    assert (await read(H.REG_RING_BASE_LO), await read(H.REG_RING_SIZE)) == (0x1234_5640, 4)
    assert await read(H.REG_RING_TAIL) == 0x5
    await side.write(H.REG_RING_CONTROL, 0)
    await set_levels(side, {"ring_busy": 1})
    await side.write(H.REG_RING_BASE_HI, 0x1)
    assert await read(H.REG_RING_BASE_HI) == 0xF_FFFF
    assert await read(H.REG_STATUS) & H.STATUS_RING_BUSY
    await set_levels(side, {"ring_busy": 0})
    assert pulses["ring_clear"] == 3

    # Sizes outside 1 to 16 are ignored, 16 is taken
    for size in (0, 17, 31):
        await side.write(H.REG_RING_SIZE, size)
        assert await read(H.REG_RING_SIZE) == 4
    await side.write(H.REG_RING_SIZE, 16)
    await side.write(H.REG_RING_TAIL, 0xFFFF)
    assert (await read(H.REG_RING_SIZE), await read(H.REG_RING_TAIL)) == (16, 0xFFFF)
    assert pulses["ring_clear"] == 4

    # Ring error, RESTART, and an error in the RESTART cycle
    await pulse(side, {"evt_ring_error": 1, "evt_ring_cause": H.RING_ERR_FETCH, "evt_ring_index": 7})
    assert await read(H.REG_RING_ERROR) == H.RING_ERROR_VALID | H.RING_ERR_FETCH << H.RING_ERROR_CAUSE_SHIFT | 7
    assert await read(H.REG_IRQ_STATUS) & H.IRQ_RING_ERROR
    assert await read(H.log_code(H.LOG_RING)) == H.LOG_CODE_VALID | H.RING_ERR_FETCH
    await side.write(H.REG_RING_CONTROL, H.RING_RESTART | H.RING_ENABLE)
    assert not await read(H.REG_RING_ERROR) & H.RING_ERROR_VALID
    assert await read(H.REG_RING_CONTROL) == H.RING_ENABLE
    await write_with_events(side, H.REG_RING_CONTROL, H.RING_RESTART | H.RING_ENABLE,
                            {"evt_ring_error": 1, "evt_ring_cause": H.RING_ERR_MALFORMED, "evt_ring_index": 9})
    assert await read(H.REG_RING_ERROR) == H.RING_ERROR_VALID | H.RING_ERR_MALFORMED << H.RING_ERROR_CAUSE_SHIFT | 9
    assert pulses["ring_restart"] == 2

    await set_levels(side, {"ring_stopped": 1, "ring_head": 0x1234, "ring_done": 0x1200})
    assert await read(H.REG_RING_CONTROL) == H.RING_ENABLE | H.RING_STOPPED
    assert (await read(H.REG_RING_HEAD), await read(H.REG_RING_DONE)) == (0x1234, 0x1200)

    host = env.sides["host"]
    for offset in RING_OFFSETS:
        await host.write(offset, 0xFFFF_FFFF)
        await host.read(offset)
    assert int(host.signal("ring_clear").value) == 0
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def ring_registers(dut):
    """Random ring register accesses while ring_busy, ring_stopped and the ring events change."""
    env = RegsEnv(dut)
    await env.start()
    ring = Profile(status_toggle=0.1, errors=0.05, gauge_step=0.2)
    busy = Profile(status_toggle=0.5, errors=0.3, gauge_step=0.8)

    async def run(side):
        for _ in range(250):
            address = random.choice(RING_OFFSETS)
            if random.random() < 0.5:
                data = random.choice((random.randint(0, 20), random_data(), H.RING_ENABLE, H.RING_RESTART, 0))
                await side.write(address, data)
            else:
                await side.read(address)
    for profile in (ring, busy, IDLE):
        env.set_profile(profile)
        await both(env, run)
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def undefined_offsets(dut):
    """Every undefined word offset of each build reads zero with pslverr, and writes there or to
    read-only registers change nothing."""
    env = RegsEnv(dut)
    env.set_profile(SPARSE)
    await env.start()

    async def run(side):
        await side.write(H.REG_CONTROL, 0x2)
        await side.write(H.REG_IRQ_ENABLE, 0x25)
        for address in side.map.undefined:
            await side.read(address)
        for address in random.sample(side.map.undefined, 60):
            await side.write(address, random.getrandbits(32))
            await side.read(random.choice(side.map.defined))
        read_only = [address for address in side.map.defined if address not in side.map.writable]
        for address in read_only:
            await side.write(address, random.getrandbits(32))
        for address in side.map.defined:
            await side.read(address)
    await both(env, run)
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def random_traffic(dut):
    """Random accesses of every kind on both instances under changing rates."""
    env = RegsEnv(dut)
    await env.start()
    for _ in range(6):
        env.set_profile(random.choice((IDLE, SPARSE, DENSE, SATURATED)))
        await both(env, lambda side: random_accesses(side, 60, None, 0.4, gap=3))
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reset_in_traffic(dut):
    """Resets of one to five cycles in mid-traffic, with writes offered in reset and an access in the first cycle after."""
    env = RegsEnv(dut)
    await env.start()
    aligned = 0
    for _ in range(16):
        env.set_profile(random.choice((SPARSE, DENSE, SATURATED)))
        traffic = [cocotb.start_soon(random_accesses(side, 1000, None, 0.5, gap=1)) for side in env]
        await env.cycles(random.randint(20, 80))

        # Reset while the traffic runs, and offer writes of ones while rst_n is low
        env.dut.rst_n.value = 0
        regs_cover.event("reset_mid_traffic")
        length = random.randint(1, 5)
        for task in traffic:
            task.cancel()
        for side in env:
            side.outstanding = 0
            side.apb.clear()
            if length > 1:
                for address in side.map.writable:
                    side.apb.write_nowait(address, 0xFFFF_FFFF)

        # Drop what is still queued two cycles before the end of reset, so the
        # transfer in flight is over by then and the next one starts at once
        if length > 1:
            await env.cycles(length - 2)
            await FallingEdge(env.dut.clk)
            for side in env:
                side.apb.clear()
            await RisingEdge(env.dut.clk)
            aligned += 1

        # A write and a read whose setup phase is the first cycle after reset
        await FallingEdge(env.dut.clk)
        for side in env:
            side.apb.clear()
            side.apb.write_nowait(random.choice(side.map.writable), random.getrandbits(32))
            side.apb.read_nowait(random.choice(side.map.defined))
        await RisingEdge(env.dut.clk)
        env.dut.rst_n.value = 1
        await both(env, lambda side: side.apb.wait())
        await both(env, lambda side: random_accesses(side, 10, side.map.defined, 0.0, gap=0))
    for side in env:
        assert side.first_cycle_accesses >= aligned, (
            f"{side.prefix}: {side.first_cycle_accesses} accesses began in the first cycle after reset, "
            f"expected at least {aligned}")
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="us")
async def cover_points(dut):
    """The event cover points of the tests above were all hit."""
    regs_cover.export("regs")
    missing = regs_cover.missing()
    assert not missing, f"cover points not hit: {missing}"
