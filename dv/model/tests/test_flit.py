"""Self-tests of the flit, CRC and receiver models."""

import random

import pytest

from dv.model import defs
from dv.model.flit import (
    Flit, Header, LinkError, LinkReceiver, LinkTransmitLog, LinkWord, PacketAssembler,
    crc32_bits, crc32_bitwise, crc_good, make_flit, pack_efficiency,
)


def test_crc_check_value():
    # CRC-32/MPEG-2 has these parameters; its published check value is 0x0376E6E7
    assert crc32_bits(int.from_bytes(b"123456789", "big"), 72) == 0x0376E6E7


def test_crc_table_matches_bitwise():
    rng = random.Random(3)
    for _ in range(20):
        value = rng.getrandbits(576)
        assert crc32_bits(value) == crc32_bitwise(value)


def test_seal_and_corruption():
    rng = random.Random(4)
    word = LinkWord(seq=5, kinds=(1, 0, 0, 0), sequenced=True)
    flit = make_flit(rng.getrandbits(512), word)
    assert crc_good(flit)
    for bit in (0, 300, 512, 575, 576, 607):
        assert not crc_good(flit ^ (1 << bit))


def test_link_word_round_trip():
    word = LinkWord(seq=200, kinds=(5, 6, 6, 1), credits=(1, 2, 3, 4, 15), init=False,
                    just_reset=True, sequenced=True, ack_valid=True, ack_seq=77,
                    replay_req=True, replay_seq=199)
    assert LinkWord.decode(word.encode()) == word
    assert word.encode() >> 61 == 0


def test_header_round_trip():
    header = Header(opcode=defs.OP_READ_DATA, err=0, mask=0xA5, tag=0xABC, line=(1 << 44) | 7, partial=True)
    assert Header.decode(header.encode()) == header
    assert header.data_slots == 5


def data_packet(opcode, kind, tag, mask, rng):
    header = Header(opcode=opcode, mask=mask, tag=tag, line=tag)
    slots = [(kind, header.encode())]
    slots += [(defs.KIND_DATA, rng.getrandbits(128)) for _ in range(defs.popcount(mask))]
    return slots


def to_flits(slots, start_seq=0):
    flits = []
    for index in range(0, len(slots), 4):
        group = slots[index:index + 4]
        group += [(defs.KIND_EMPTY, 0)] * (4 - len(group))
        payload = 0
        for slot_index, (_, value) in enumerate(group):
            payload |= value << (128 * slot_index)
        word = LinkWord(seq=(start_seq + len(flits)) % 256, kinds=tuple(k for k, _ in group), sequenced=True)
        flits.append(make_flit(payload, word))
    return flits


def test_assembler_three_responses_in_one_flit():
    rng = random.Random(5)
    slots = data_packet(defs.OP_READ_DATA, defs.KIND_DAT, 1, 0x07, rng)
    slots += data_packet(defs.OP_READ_DATA, defs.KIND_DAT, 2, 0x01, rng)
    slots += data_packet(defs.OP_READ_DATA, defs.KIND_DAT, 3, 0xFF, rng)
    flits = to_flits(slots)
    kinds = Flit.decode(flits[0]).word.kinds
    assert kinds == (defs.KIND_DAT, defs.KIND_DATA, defs.KIND_DATA, defs.KIND_DATA)
    assembler = PacketAssembler("rx")
    packets = []
    for flit in flits:
        packets += assembler.take(Flit.decode(flit))
    assert [p.header.tag for p in packets] == [1, 2, 3]
    assert [len(p.slots) for p in packets] == [3, 1, 8]
    assert sorted(packets[2].sectors()) == list(range(8))


def assemble(flits):
    assembler = PacketAssembler("rx")
    packets = []
    for flit in flits:
        packets += assembler.take(Flit.decode(flit))
    return packets


def test_assembler_skips_empty_slots_after_a_pause():
    rng = random.Random(6)
    slots = data_packet(defs.OP_READ_DATA, defs.KIND_DAT, 1, 0x3F, rng)
    # the source pauses after two sectors, then after four
    paused = slots[:3] + [(defs.KIND_EMPTY, 0)] + slots[3:5] + [(defs.KIND_EMPTY, 0)] * 2
    paused += [(defs.KIND_EMPTY, 0)] * 4 + slots[5:]
    paused += data_packet(defs.OP_READ_DATA, defs.KIND_DAT, 2, 0x01, rng)
    packets = assemble(to_flits(paused))
    assert [p.header.tag for p in packets] == [1, 2]
    assert packets[0].slots == [value for _, value in slots[1:]]


def test_assembler_rejects_data_after_a_gap_in_one_flit():
    rng = random.Random(6)
    slots = data_packet(defs.OP_READ_DATA, defs.KIND_DAT, 1, 0x03, rng)
    slots.insert(2, (defs.KIND_EMPTY, 0))
    with pytest.raises(LinkError, match="after an empty slot"):
        assemble(to_flits(slots))


def test_assembler_rejects_packet_inside_packet():
    rng = random.Random(6)
    slots = data_packet(defs.OP_WRITE_SECTORS, defs.KIND_WRT, 1, 0x1F, rng)
    inner = (defs.KIND_REQ, Header(opcode=defs.OP_READ_SECTORS, mask=1, tag=2).encode())
    # next flit after a pause starts with a header while the write still has two slots to go
    gapped = slots[:4] + [inner] + [(defs.KIND_EMPTY, 0)] * 3 + slots[4:]
    with pytest.raises(LinkError, match="header inside a data packet"):
        assemble(to_flits(gapped))


def init_flit(just_reset):
    return make_flit(0, LinkWord(init=True, just_reset=just_reset))


def test_receiver_go_back_n():
    rng = random.Random(7)
    slots = []
    for tag in range(12):
        slots += data_packet(defs.OP_READ_DATA, defs.KIND_DAT, tag, 0x0F, rng)
    flits = to_flits(slots)
    receiver = LinkReceiver("rx")
    assert receiver.take(init_flit(False)) is None
    accepted = []
    # flit 2 is corrupted, 3 and 4 follow, then the sender replays from 2
    stream = flits[:2] + [flits[2] ^ (1 << 100)] + flits[3:5] + flits[2:]
    for raw in stream:
        flit = receiver.take(raw)
        if flit is not None:
            accepted.append(flit.word.seq)
    assert accepted == list(range(len(flits)))
    assert receiver.crc_errors == 1
    log = LinkTransmitLog("tx")
    for raw in flits[:5] + flits[2:]:
        log.take(raw)
    assert log.resends == 3


def test_transmit_log_catches_changed_resend():
    rng = random.Random(8)
    flits = to_flits(data_packet(defs.OP_READ_DATA, defs.KIND_DAT, 1, 0xFF, rng))
    log = LinkTransmitLog("tx")
    for raw in flits:
        log.take(raw)
    changed = Flit.decode(flits[1])
    word = changed.word
    word.credits = (1, 0, 0, 0, 0)
    with pytest.raises(LinkError):
        log.take(make_flit(changed.payload, word))


def test_idle_flit_ends_error_wait():
    receiver = LinkReceiver("rx")
    receiver.take(init_flit(False))
    receiver.take(make_flit(0, LinkWord(seq=0, kinds=(1, 0, 0, 0), sequenced=True)) ^ 1)
    assert receiver.error_pending
    receiver.take(make_flit(0, LinkWord(seq=0)))
    assert not receiver.error_pending


def test_pack_efficiency_figures():
    assert pack_efficiency([2]) == pytest.approx(2 / 3)
    assert pack_efficiency([8]) == pytest.approx(8 / 9)
