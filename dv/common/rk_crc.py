"""CRC-32 of a flit, as the interface specification defines it (Link, CRC).

The CRC covers flit bits 575..0, shifted in from bit 575 down to bit 0, with
polynomial 0x04C11DB7, initial value all ones, no reflection and no final
inversion. It sits in flit bits 607..576, most significant bit at 607.
"""

POLY = 0x04C11DB7
INIT = 0xFFFFFFFF
CRC_BITS = 32
COVERED_BITS = 576
FLIT_BITS = 608
CRC_MASK = (1 << CRC_BITS) - 1
COVERED_MASK = (1 << COVERED_BITS) - 1


def crc32_bits(value, bits=COVERED_BITS):
    """CRC of the low `bits` bits of `value`, most significant bit first."""
    crc = INIT
    for position in range(bits - 1, -1, -1):
        feedback = ((crc >> (CRC_BITS - 1)) ^ (value >> position)) & 1
        crc = (crc << 1) & CRC_MASK
        if feedback:
            crc ^= POLY
    return crc


def _byte_table():
    table = []
    for byte in range(256):
        crc = byte << (CRC_BITS - 8)
        for _ in range(8):
            if crc & (1 << (CRC_BITS - 1)):
                crc = ((crc << 1) ^ POLY) & CRC_MASK
            else:
                crc = (crc << 1) & CRC_MASK
        table.append(crc)
    return table


_TABLE = _byte_table()


def crc32_flit(value):
    """CRC of a 576-bit integer (payload and link word), byte at a time."""
    crc = INIT
    for position in range(COVERED_BITS - 8, -8, -8):
        byte = (value >> position) & 0xFF
        crc = ((crc << 8) & CRC_MASK) ^ _TABLE[((crc >> (CRC_BITS - 8)) ^ byte) & 0xFF]
    return crc


def seal(value):
    """Return the 608-bit flit for a 576-bit payload and link word."""
    value &= COVERED_MASK
    return (crc32_flit(value) << COVERED_BITS) | value


def crc_good(flit):
    """True when a 608-bit flit carries the right CRC."""
    return (flit >> COVERED_BITS) & CRC_MASK == crc32_flit(flit & COVERED_MASK)


if __name__ == "__main__":
    import random

    # The bitwise and byte-wise forms must agree
    generator = random.Random(1)
    for _ in range(200):
        sample = generator.getrandbits(COVERED_BITS)
        assert crc32_bits(sample) == crc32_flit(sample)
    # Known value: CRC-32/MPEG-2 of the ASCII check string "123456789"
    assert crc32_bits(int.from_bytes(b"123456789", "big"), 72) == 0x0376E6E7
    print("rk_crc self-check passed")
