"""Smoke tests of the common library against small Python models."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CLOCK_NS = 2.5


def width(signal):
    return len(signal)


async def start(dut):
    """Start the clock, drive every input idle, and hold reset for a few cycles."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for name in (
        "fifo_s_valid", "fifo_s_data", "fifo_m_ready",
        "fifo_ram_s_valid", "fifo_ram_s_data", "fifo_ram_m_ready",
        "arb_request", "arb_advance",
        "credit_load", "credit_load_value", "credit_add", "credit_sub",
        "popcount_in",
        "sp_en", "sp_we", "sp_addr", "sp_wdata",
        "tp_wr_en", "tp_wr_addr", "tp_wr_data", "tp_rd_en", "tp_rd_addr",
    ):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def fifo_traffic(dut, prefix, depth, cycles, push_rate, pop_rate):
    """Random pushes and pops, checked against a deque and the depth."""
    s_valid = getattr(dut, prefix + "_s_valid")
    s_ready = getattr(dut, prefix + "_s_ready")
    s_data = getattr(dut, prefix + "_s_data")
    m_valid = getattr(dut, prefix + "_m_valid")
    m_ready = getattr(dut, prefix + "_m_ready")
    m_data = getattr(dut, prefix + "_m_data")
    count = getattr(dut, prefix + "_count")
    data_mask = (1 << width(s_data)) - 1
    model = deque()
    pushed = 0
    popped = 0
    for cycle in range(cycles):
        offer = random.random() < push_rate
        word = random.getrandbits(width(s_data)) & data_mask
        s_valid.value = int(offer)
        s_data.value = word
        take = random.random() < pop_rate
        m_ready.value = int(take)
        await ReadOnly()
        assert int(count.value) == len(model), f"{prefix} cycle {cycle}: count {int(count.value)} model {len(model)}"
        assert int(s_ready.value) == int(len(model) < depth), f"{prefix} cycle {cycle}: s_ready wrong"
        if int(m_valid.value):
            assert model, f"{prefix} cycle {cycle}: m_valid while the model is empty"
            assert int(m_data.value) == model[0], f"{prefix} cycle {cycle}: data {int(m_data.value):#x} expected {model[0]:#x}"
        popping = take and int(m_valid.value)
        pushing = offer and int(s_ready.value)
        await RisingEdge(dut.clk)
        if popping:
            model.popleft()
            popped += 1
        if pushing:
            model.append(word)
            pushed += 1
    s_valid.value = 0
    m_ready.value = 0
    return pushed, popped


@cocotb.test(timeout_time=200, timeout_unit="us")
async def fifo_random_backpressure(dut):
    """Both FIFOs under random push and pop rates, from sparse to saturated."""
    await start(dut)
    depth = int(dut.FIFO_DEPTH.value)
    ram_depth = int(dut.FIFO_RAM_DEPTH.value)
    for push_rate, pop_rate in ((0.3, 0.9), (0.9, 0.3), (1.0, 1.0), (0.7, 0.7), (0.5, 0.5)):
        results = [
            cocotb.start_soon(fifo_traffic(dut, "fifo", depth, 600, push_rate, pop_rate)),
            cocotb.start_soon(fifo_traffic(dut, "fifo_ram", ram_depth, 600, push_rate, pop_rate)),
        ]
        for task in results:
            pushed, popped = await task
            assert pushed > 0 and popped > 0
        for _ in range(2 * max(depth, ram_depth) + 4):
            dut.fifo_m_ready.value = 1
            dut.fifo_ram_m_ready.value = 1
            await RisingEdge(dut.clk)
        dut.fifo_m_ready.value = 0
        dut.fifo_ram_m_ready.value = 0
        await ReadOnly()
        assert int(dut.fifo_count.value) == 0 and int(dut.fifo_ram_count.value) == 0
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def fifo_ram_full_rate(dut):
    """A steady stream through the RAM FIFO moves one word every cycle."""
    await start(dut)
    model = deque()
    moved = 0
    cycles = 400
    for cycle in range(cycles):
        word = random.getrandbits(width(dut.fifo_ram_s_data))
        dut.fifo_ram_s_valid.value = 1
        dut.fifo_ram_s_data.value = word
        dut.fifo_ram_m_ready.value = 1
        await ReadOnly()
        pushing = int(dut.fifo_ram_s_ready.value)
        popping = int(dut.fifo_ram_m_valid.value)
        if popping:
            assert int(dut.fifo_ram_m_data.value) == model[0]
        await RisingEdge(dut.clk)
        if popping:
            model.popleft()
            moved += 1
        if pushing:
            model.append(word)
    dut.fifo_ram_s_valid.value = 0
    assert moved >= cycles - 4, f"only {moved} words in {cycles} cycles"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def arbiter_round_robin(dut):
    """Grants follow a round-robin pointer that moves only on advance."""
    await start(dut)
    count = width(dut.arb_request)
    pointer = 0
    for cycle in range(2000):
        request = random.getrandbits(count) if random.random() < 0.9 else 0
        advance = random.random() < 0.6
        dut.arb_request.value = request
        dut.arb_advance.value = int(advance)
        expected = 0
        for offset in range(count):
            index = (pointer + offset) % count
            if request >> index & 1:
                expected = 1 << index
                break
        await ReadOnly()
        grant = int(dut.arb_grant.value)
        assert grant == expected, f"cycle {cycle}: request {request:#x} pointer {pointer} grant {grant:#x} expected {expected:#x}"
        await RisingEdge(dut.clk)
        if advance and expected:
            pointer = (expected.bit_length()) % count


@cocotb.test(timeout_time=100, timeout_unit="us")
async def credit_counter_load_add_sub(dut):
    """Load wins, and add and subtract land in the same cycle."""
    await start(dut)
    bits = width(dut.credit_count)
    top = (1 << bits) - 1
    model = 0
    for cycle in range(2000):
        load = random.random() < 0.05
        load_value = random.randint(0, top)
        add = random.randint(0, min(8, top - model))
        sub = random.randint(0, min(8, model + add))
        dut.credit_load.value = int(load)
        dut.credit_load_value.value = load_value
        dut.credit_add.value = add
        dut.credit_sub.value = sub
        await ReadOnly()
        assert int(dut.credit_count.value) == model, f"cycle {cycle}: count {int(dut.credit_count.value)} expected {model}"
        await RisingEdge(dut.clk)
        model = load_value if load else model + add - sub


@cocotb.test(timeout_time=20, timeout_unit="us")
async def popcount_exhaustive(dut):
    """Every byte value."""
    await start(dut)
    for value in range(256):
        dut.popcount_in.value = value
        await ReadOnly()
        assert int(dut.popcount_count.value) == bin(value).count("1")
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def rams_random_access(dut):
    """Random reads and writes on both RAMs, with the read data held between reads."""
    await start(dut)
    depth = 2 ** width(dut.sp_addr)
    data_bits = width(dut.sp_wdata)
    single_port = {}
    two_port = {}
    sp_expected = None
    tp_expected = None
    for address in range(depth):
        single_port[address] = random.getrandbits(data_bits)
        two_port[address] = random.getrandbits(data_bits)
    for address in range(depth):
        dut.sp_en.value = 1
        dut.sp_we.value = 1
        dut.sp_addr.value = address
        dut.sp_wdata.value = single_port[address]
        dut.tp_wr_en.value = 1
        dut.tp_wr_addr.value = address
        dut.tp_wr_data.value = two_port[address]
        await RisingEdge(dut.clk)
    dut.tp_wr_en.value = 0
    for cycle in range(3000):
        sp_en = random.random() < 0.7
        sp_we = random.random() < 0.4
        sp_addr = random.randrange(depth)
        sp_wdata = random.getrandbits(data_bits)
        tp_wr_en = random.random() < 0.5
        tp_rd_en = random.random() < 0.5
        tp_wr_addr = random.randrange(depth)
        tp_rd_addr = tp_wr_addr if random.random() < 0.2 else random.randrange(depth)
        tp_wr_data = random.getrandbits(data_bits)
        dut.sp_en.value = int(sp_en)
        dut.sp_we.value = int(sp_we)
        dut.sp_addr.value = sp_addr
        dut.sp_wdata.value = sp_wdata
        dut.tp_wr_en.value = int(tp_wr_en)
        dut.tp_wr_addr.value = tp_wr_addr
        dut.tp_wr_data.value = tp_wr_data
        dut.tp_rd_en.value = int(tp_rd_en)
        dut.tp_rd_addr.value = tp_rd_addr
        await ReadOnly()
        if sp_expected is not None:
            assert int(dut.sp_rdata.value) == sp_expected, f"cycle {cycle}: single-port read {int(dut.sp_rdata.value):#x} expected {sp_expected:#x}"
        if tp_expected is not None:
            assert int(dut.tp_rd_data.value) == tp_expected, f"cycle {cycle}: two-port read {int(dut.tp_rd_data.value):#x} expected {tp_expected:#x}"
        await RisingEdge(dut.clk)
        if sp_en and not sp_we:
            sp_expected = single_port[sp_addr]
        if sp_en and sp_we:
            single_port[sp_addr] = sp_wdata
        if tp_rd_en:
            tp_expected = two_port[tp_rd_addr]
        if tp_wr_en:
            two_port[tp_wr_addr] = tp_wr_data


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_in_mid_traffic(dut):
    """A reset in mid-traffic empties both FIFOs, and a push in the first cycle after it goes through."""
    await start(dut)
    for prefix in ("fifo", "fifo_ram"):
        getattr(dut, prefix + "_s_valid").value = 1
        getattr(dut, prefix + "_m_ready").value = 0
    dut.credit_add.value = 5
    dut.arb_request.value = 0b110
    dut.arb_advance.value = 1
    for cycle in range(3):
        dut.fifo_s_data.value = cycle
        dut.fifo_ram_s_data.value = cycle
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.credit_add.value = 0
    dut.arb_advance.value = 0
    dut.fifo_s_data.value = 0x1234
    dut.fifo_ram_s_data.value = 0x1234
    await ReadOnly()
    for prefix in ("fifo", "fifo_ram"):
        assert int(getattr(dut, prefix + "_count").value) == 0, f"{prefix} count survives reset"
        assert int(getattr(dut, prefix + "_m_valid").value) == 0, f"{prefix} m_valid survives reset"
        assert int(getattr(dut, prefix + "_s_ready").value) == 1, f"{prefix} not ready after reset"
    assert int(dut.credit_count.value) == 0, "credits survive reset"
    assert int(dut.arb_grant.value) == 0b010, "arbiter pointer survives reset"
    await RisingEdge(dut.clk)
    for prefix in ("fifo", "fifo_ram"):
        getattr(dut, prefix + "_s_valid").value = 0
        getattr(dut, prefix + "_m_ready").value = 1
    await ReadOnly()
    for prefix in ("fifo", "fifo_ram"):
        assert int(getattr(dut, prefix + "_m_valid").value) == 1, f"{prefix} lost the first push after reset"
        assert int(getattr(dut, prefix + "_m_data").value) == 0x1234, f"{prefix} first word after reset is wrong"
    await RisingEdge(dut.clk)
    await ReadOnly()
    for prefix in ("fifo", "fifo_ram"):
        assert int(getattr(dut, prefix + "_count").value) == 0, f"{prefix} holds more than the one word"
