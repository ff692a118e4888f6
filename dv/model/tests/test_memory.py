"""Self-tests of the AXI arithmetic, the memory order and the GPU port scoreboard."""

import pytest

from dv.model import defs
from dv.model.agents import GpuPortModel
from dv.model.axi import Burst, granule_mask, read_beat_data
from dv.model.memory import CheckError, MemoryModel


def test_burst_acceptance():
    assert Burst(0x1000, 1, 6, defs.BURST_INCR).accepted()
    assert not Burst(0x1040, 1, 6, defs.BURST_INCR).accepted()
    assert not Burst(0x1000, 0, 7, defs.BURST_INCR).accepted()
    assert not Burst(0x1000, 0, 4, defs.BURST_FIXED).accepted()
    assert Burst(0x1070, 3, 4, defs.BURST_WRAP).accepted()
    assert not Burst(0x1070, 2, 4, defs.BURST_WRAP).accepted()
    assert not Burst(0x1078, 3, 4, defs.BURST_WRAP).accepted()
    assert Burst(0x107F, 0, 0, defs.BURST_INCR).accepted()
    assert not Burst(0x1078, 1, 3, defs.BURST_INCR).accepted()
    assert Burst(0x1008, 6, 4, defs.BURST_INCR).accepted()


def test_wrap_addresses_and_sectors():
    burst = Burst(0x1070, 3, 4, defs.BURST_WRAP)
    assert burst.beat_addresses() == [0x1070, 0x1040, 0x1050, 0x1060]
    assert burst.sector_mask() == 0xF0
    assert Burst(0x1008, 0, 4, defs.BURST_INCR).sector_mask() == 0x01


def test_granule_mask():
    assert granule_mask(0x04, 0) == 0x04
    assert granule_mask(0x04, 1) == 0x0C
    assert granule_mask(0x18, 2) == 0xFF
    assert granule_mask(0x01, 3) == 0xFF


def test_read_rule_with_pending_write():
    memory = MemoryModel(seed=1)
    line = 0x20
    old = memory.image(line)
    bound_before = memory.bound_now(line)
    write = memory.open_write("w", line)
    memory.write_data(write, {0: old[0] ^ 0xFF})
    bound_after = memory.bound_now(line)
    new_byte = old[0] ^ 0xFF
    memory.check(bound_before, {0: old[0]}, "old value before the AW")
    memory.check(bound_before, {0: new_byte}, "new value before the AW")
    with pytest.raises(CheckError):
        memory.check(bound_after, {0: old[0]}, "old value after the AW")
    memory.commit_write(write)
    with pytest.raises(CheckError):
        memory.check(memory.bound_now(line), {0: old[0]}, "old value after B")


def test_torn_read_is_caught():
    memory = MemoryModel(seed=2)
    line = 0x40
    bound = memory.bound_now(line)
    old = memory.image(line)
    memory.store(line, {0: old[0] ^ 1, 100: old[100] ^ 1})
    memory.check(bound, {0: old[0], 100: old[100]}, "old copy")
    memory.check(bound, {0: old[0] ^ 1, 100: old[100] ^ 1}, "new copy")
    with pytest.raises(CheckError):
        memory.check(bound, {0: old[0] ^ 1, 100: old[100]}, "torn copy")


def test_gpu_port_read_beats():
    memory = MemoryModel(seed=3)
    port = GpuPortModel(memory)
    burst = Burst(0x2010, 1, 4, defs.BURST_INCR)
    port.ar(10, 5, burst)
    beats = read_beat_data(burst, memory.image(burst.line))
    port.r(20, 5, beats[0], 0, 0)
    port.r(21, 5, beats[1], 0, 1)
    assert port.reads_done == 1
    port.ar(30, 5, burst)
    port.r(40, 5, beats[0] | 1 << 511, 0, 0)
    with pytest.raises(CheckError):
        port.r(41, 5, beats[1], 0, 1)


def test_gpu_port_rejected_burst():
    memory = MemoryModel(seed=4)
    port = GpuPortModel(memory)
    port.ar(1, 3, Burst(0x2070, 1, 5, defs.BURST_INCR))
    port.r(2, 3, 0, defs.RESP_SLVERR, 0)
    port.r(3, 3, 0, defs.RESP_SLVERR, 1)
    assert port.slverr_reads == 1


def test_gpu_port_write_then_read_same_id():
    memory = MemoryModel(seed=5)
    port = GpuPortModel(memory)
    burst = Burst(0x3000, 0, 4, defs.BURST_INCR)
    port.aw(1, 7, burst)
    port.w(2, 0xAB, 0x1, 1)
    port.ar(3, 7, burst)
    port.b(50, 7, 0)
    expected = read_beat_data(burst, memory.image(burst.line))
    assert expected[0] & 0xFF == 0xAB
    port.r(60, 7, expected[0], 0, 1)
    stale = Burst(0x3000, 0, 4, defs.BURST_INCR)
    port.ar(61, 7, stale)
    with pytest.raises(CheckError):
        port.r(70, 7, expected[0] ^ 0xFF, 0, 1)


def test_poison_cleared_before_answer():
    memory = MemoryModel(seed=6)
    port = GpuPortModel(memory)
    burst = Burst(0x4000, 0, 4, defs.BURST_INCR)
    memory.poison(burst.line)
    port.aw(1, 2, burst)
    port.w(2, 0xCD, 0x1, 1)
    port.ar(3, 4, burst)
    memory.order(burst.line).poisoned = False
    port.b(40, 2, defs.RESP_SLVERR)
    port.r(41, 4, 0, defs.RESP_SLVERR, 1)
    assert port.slverr_writes == 1 and port.slverr_reads == 1

    # never poisoned while open
    port.aw(50, 2, burst)
    port.w(51, 0xCD, 0x1, 1)
    with pytest.raises(CheckError):
        port.b(60, 2, defs.RESP_SLVERR)


def test_poison_set_and_cleared_while_open():
    memory = MemoryModel(seed=7)
    port = GpuPortModel(memory)
    burst = Burst(0x5000, 0, 4, defs.BURST_INCR)
    port.ar(1, 4, burst)
    memory.poison(burst.line)
    memory.order(burst.line).poisoned = False
    port.r(30, 4, 0, defs.RESP_SLVERR, 1)
    assert port.slverr_reads == 1
