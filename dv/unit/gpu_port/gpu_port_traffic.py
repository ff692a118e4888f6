"""Random AXI bursts for the GPU port tests."""

from cocotbext.axi import AxiBurstType

from dv.model import defs

CPU_BASE_LINE = 0x200000
LINES_PER_PAGE = 4096 // defs.LINE_BYTES


def line_address(line):
    return line << defs.LINE_SHIFT


def wrap_allowed(line):
    # The AXI master splits bursts at 4 KB, which would cut a WRAP burst in the last line of a page
    return line % LINES_PER_PAGE != LINES_PER_PAGE - 1


def random_read(rng, line, wrap_rate=0.2, sizes=(4, 5, 6, 6, 6, 0, 1, 2, 3)):
    """(address, length, burst, size) of a legal read inside one line."""
    if wrap_allowed(line) and rng.random() < wrap_rate:
        size = rng.choice((4, 5, 6))
        beats = rng.choice([b for b in (2, 4, 8, 16) if b << size <= defs.LINE_BYTES])
        total = beats << size
        window = rng.randrange(0, defs.LINE_BYTES, total)
        start = window + (rng.randrange(beats) << size)
        return line_address(line) + start, total, AxiBurstType.WRAP, size
    size = rng.choice(sizes)
    longest = min(defs.LINE_BYTES, 16 << size)
    length = rng.randint(1, longest) if rng.random() < 0.3 else rng.choice(range(16, longest + 1, 16))
    offset = rng.randint(0, defs.LINE_BYTES - length)
    return line_address(line) + offset, length, AxiBurstType.INCR, size


def random_write(rng, line):
    """(address, data, size) of a legal INCR write inside one line, often not sector aligned."""
    size = rng.choice((4, 5, 6, 6))
    length = rng.randint(1, defs.LINE_BYTES) if rng.random() < 0.5 else rng.choice(range(16, 129, 16))
    offset = rng.randint(0, defs.LINE_BYTES - length)
    data = bytes(rng.getrandbits(8) for _ in range(length))
    return line_address(line) + offset, data, size


def sector_read(line, first, count=1):
    """A read of whole sectors: (address, length, burst, size)."""
    return line_address(line) + first * defs.SECTOR_BYTES, count * defs.SECTOR_BYTES, AxiBurstType.INCR, 4
