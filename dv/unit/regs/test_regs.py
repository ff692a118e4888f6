"""Agent register block tests on a device and a host instance."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import regs_cover
from model import defs
from regs_env import DENSE, IDLE, SATURATED, SPARSE, RegsEnv
from regs_model import COUNTERS, REGISTERS

DEFINED = sorted(REGISTERS)
WRITABLE = (defs.REG_CONTROL, defs.REG_IRQ_STATUS, defs.REG_IRQ_ENABLE)
UNDEFINED = [address for address in range(0, 1 << 12, 4) if address not in REGISTERS]


def as_int(data):
    return int.from_bytes(data, "little")


async def both(env, make):
    """Run one coroutine per instance and wait for both."""
    tasks = [cocotb.start_soon(make(side)) for side in env]
    for task in tasks:
        await task


def random_data():
    return random.choice((0, 0xFFFF_FFFF, random.getrandbits(32), random.getrandbits(3)))


async def random_accesses(side, count, offsets=None, write_share=0.4, gap=3):
    """Random reads and writes, each checked by the scoreboard."""
    for _ in range(count):
        address = random.choice(offsets) if offsets else random.choice(DEFINED + random.sample(UNDEFINED, 2))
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
        for address in DEFINED:
            await side.read(address)
        assert as_int(await side.apb.read(defs.REG_ID)) == side.model.id_value
        assert as_int(await side.apb.read(defs.REG_VERSION)) == defs.VERSION
    await both(env, check)
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def control_and_enable(dut):
    """CONTROL and IRQ_ENABLE written with random words and read back, cfg_granule checked every cycle."""
    env = RegsEnv(dut)
    env.set_profile(IDLE)
    await env.start()
    await both(env, lambda side: random_accesses(side, 150, [defs.REG_CONTROL, defs.REG_IRQ_ENABLE], 0.5))
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def status_follows_inputs(dut):
    """STATUS read while link_up and filter_trusted toggle."""
    env = RegsEnv(dut)
    await env.start()
    env.set_profile(SPARSE)
    await both(env, lambda side: random_accesses(side, 100, [defs.REG_STATUS], 0.0, gap=6))
    env.set_profile(DENSE)
    await both(env, lambda side: random_accesses(side, 100, [defs.REG_STATUS], 0.0, gap=2))
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def interrupts(dut):
    """Events set IRQ_STATUS, writes of ones clear it, and irq follows the enabled bits."""
    env = RegsEnv(dut)
    await env.start()
    offsets = [defs.REG_IRQ_STATUS, defs.REG_IRQ_ENABLE, defs.REG_ERROR_LOG]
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
            await side.read(defs.REG_ERROR_LOG)
            await side.write(defs.REG_IRQ_STATUS, random.choice((0x4, 0x7, 0x3)))
            await side.read(defs.REG_ERROR_LOG)
            await side.read(defs.REG_IRQ_STATUS)
            for _ in range(random.randint(0, 12)):
                await RisingEdge(side.dut.clk)
    for profile in (SPARSE, DENSE, SATURATED):
        env.set_profile(profile)
        await both(env, run)
    env.finish()


async def pulse(side, values, in_access=False):
    """Drive the named inputs for one cycle from the next edge on."""
    await RisingEdge(side.dut.clk)
    side.drive({**side.held, **values})
    if in_access:
        await ReadOnly()
        assert int(side.signal("apb_psel").value) and int(side.signal("apb_penable").value), "pulse missed the access cycle"
    await RisingEdge(side.dut.clk)
    side.drive({**side.held, "evt_protocol_error": 0, "evt_link_down": 0, "stat_crc_error": 0})


async def clear_with_events(side, mask, values):
    """Write mask to IRQ_STATUS with the given inputs pulsed in the write's access cycle."""
    await FallingEdge(side.dut.clk)
    side.apb.write_nowait(defs.REG_IRQ_STATUS, mask)
    await RisingEdge(side.dut.clk)
    await pulse(side, values, in_access=True)
    await side.apb.wait()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def error_log_directed(dut):
    """Two short cases: ERROR_LOG after a clear with no new error, and an error in the clearing cycle."""
    env = RegsEnv(dut)
    env.stimulus_on = False
    await env.start()
    results = {}

    async def run(side):
        await pulse(side, {"evt_protocol_error": 1, "evt_error_code": defs.ERR_POISON})
        await env.cycles(2)
        logged = as_int(await side.apb.read(defs.REG_ERROR_LOG))
        await side.apb.write(defs.REG_IRQ_STATUS, 0x4)
        after_clear = as_int(await side.apb.read(defs.REG_ERROR_LOG))

        await pulse(side, {"evt_protocol_error": 1, "evt_error_code": defs.ERR_SLVERR})
        await clear_with_events(side, 0x4, {"evt_protocol_error": 1, "evt_error_code": defs.ERR_LINK})
        await env.cycles(2)
        status = as_int(await side.apb.read(defs.REG_IRQ_STATUS))
        clearing_cycle = as_int(await side.apb.read(defs.REG_ERROR_LOG))
        results[side.prefix] = (logged, after_clear, status, clearing_cycle)
    await both(env, run)

    problems = []
    for prefix, (logged, after_clear, status, clearing_cycle) in results.items():
        if logged != defs.ERR_POISON:
            problems.append(f"{prefix}: POISON logged, ERROR_LOG reads {logged}")
        if after_clear != defs.ERR_OK:
            problems.append(f"{prefix}: PROTOCOL_ERROR cleared with no error since, ERROR_LOG reads {after_clear}, expected 0")
        if not status & 0x4:
            problems.append(f"{prefix}: error in the clearing cycle, PROTOCOL_ERROR not set (IRQ_STATUS {status:#x})")
        if clearing_cycle != defs.ERR_LINK:
            problems.append(f"{prefix}: error LINK in the clearing cycle, ERROR_LOG reads {clearing_cycle}, expected {defs.ERR_LINK}")
    assert not problems, "; ".join(problems)
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="us")
async def clear_in_event_cycle(dut):
    """Each IRQ_STATUS bit cleared in the cycle its event arrives stays set, and irq stays high."""
    env = RegsEnv(dut)
    env.stimulus_on = False
    await env.start()
    events = (("evt_link_down", 0x1), ("stat_crc_error", 0x2), ("evt_protocol_error", 0x4))

    async def run(side):
        await side.apb.write(defs.REG_IRQ_ENABLE, 0x7)
        for name, bit in events:
            await pulse(side, {name: 1, "evt_error_code": defs.ERR_DECERR})
            await clear_with_events(side, 0x7, {name: 1, "evt_error_code": defs.ERR_DECERR})
            status = as_int(await side.apb.read(defs.REG_IRQ_STATUS))
            assert status == bit, f"{side.prefix}: {name} in the clearing cycle, IRQ_STATUS {status:#x}, expected {bit:#x}"
            assert int(side.signal("irq").value) == 1
            await side.apb.write(defs.REG_IRQ_STATUS, 0x7)
            await side.apb.write(defs.REG_IRQ_STATUS, 0x7)
            assert as_int(await side.apb.read(defs.REG_IRQ_STATUS)) == 0
    await both(env, run)
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def counters(dut):
    """Every counter adds its random pulse stream exactly, read while it counts and once the stream stops."""
    env = RegsEnv(dut)
    await env.start()
    totals = {side.prefix: dict.fromkeys(COUNTERS, 0) for side in env}
    offsets = list(COUNTERS)
    for profile in (SPARSE, DENSE, SATURATED, IDLE, DENSE):
        env.set_profile(profile)
        await both(env, lambda side: random_accesses(side, 80, offsets, 0.1, gap=5))

    # Stop the streams and compare with the model's totals
    env.set_profile(IDLE)
    await env.cycles(4)

    async def final(side):
        for address in offsets:
            totals[side.prefix][address] = as_int(await side.apb.read(address))
        for address in offsets:
            assert totals[side.prefix][address] == side.model.counters[address], (
                f"{side.prefix} {REGISTERS[address]} {totals[side.prefix][address]} "
                f"expected {side.model.counters[address]}")
        assert side.model.counters[defs.REG_CNT_SLOTS_TX] > 1000
    await both(env, final)
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def undefined_offsets(dut):
    """Every undefined word offset reads zero with pslverr, and writes there or to read-only registers change nothing."""
    env = RegsEnv(dut)
    env.set_profile(SPARSE)
    await env.start()

    async def run(side):
        await side.write(defs.REG_CONTROL, 0x2)
        await side.write(defs.REG_IRQ_ENABLE, 0x5)
        for address in UNDEFINED:
            await side.read(address)
        for address in random.sample(UNDEFINED, 60):
            await side.write(address, random.getrandbits(32))
            await side.read(random.choice(DEFINED))
        read_only = [address for address in DEFINED if address not in WRITABLE]
        for address in read_only:
            await side.write(address, random.getrandbits(32))
        for address in DEFINED:
            await side.read(address)
    await both(env, run)
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def random_traffic(dut):
    """Random accesses of every kind on both instances under changing pulse rates."""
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
            for address in WRITABLE:
                side.apb.write_nowait(address, 0xFFFF_FFFF)
        await env.cycles(length - 1)

        # A write and a read whose setup phase is the first cycle after reset
        await FallingEdge(env.dut.clk)
        for side in env:
            side.apb.clear()
            side.apb.write_nowait(random.choice(WRITABLE), random.getrandbits(32))
            side.apb.read_nowait(random.choice(DEFINED))
        await RisingEdge(env.dut.clk)
        env.dut.rst_n.value = 1
        await both(env, lambda side: side.apb.wait())
        await both(env, lambda side: random_accesses(side, 10, DEFINED, 0.0, gap=0))
    for side in env:
        assert side.first_cycle_accesses >= 8, f"{side.prefix}: only {side.first_cycle_accesses} accesses began in the first cycle after reset"
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="us")
async def cover_points(dut):
    """The event cover points of the tests above were all hit."""
    regs_cover.export("regs")
    missing = regs_cover.missing()
    assert not missing, f"cover points not hit: {missing}"
