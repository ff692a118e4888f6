"""Error log registers of either agent, read and checked as the specification gives them."""

from .regs import parse

VALUES = parse()
LOG_BASE = VALUES.get("REG_LOG_BASE", 0x100)
LOG_STRIDE = VALUES.get("REG_LOG_STRIDE", 0x10)
CODE_VALID = VALUES.get("LOG_CODE_VALID", 1 << 31)
PROTOCOL = VALUES.get("LOG_PROTOCOL", 0)
LINK = VALUES.get("LOG_LINK", 1)
MEMORY = VALUES.get("LOG_MEMORY", 2)
RING = VALUES.get("LOG_RING", 3)
POISON = VALUES.get("LOG_POISON", 4)
NAMES = {PROTOCOL: "protocol", LINK: "link", MEMORY: "memory", RING: "ring", POISON: "poison"}
ADDR_HI_MASK = 0x1FFF


async def _read(apb, address):
    value = await apb.read(address)
    return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)


async def read_log(apb, log_class):
    """(CODE, ADDR_LO, ADDR_HI, COUNT) of one class."""
    base = LOG_BASE + LOG_STRIDE * log_class
    return tuple([await _read(apb, base + offset) for offset in (0x0, 0x4, 0x8, 0xC)])


async def clear_log(apb, log_class):
    await apb.write(LOG_BASE + LOG_STRIDE * log_class, bytes(4))


def expected_log(code, address, count):
    """Register values for a first error of `code` at `address` (a line, tag, sequence number or index)."""
    return (CODE_VALID | code, address & 0xFFFFFFFF, (address >> 32) & ADDR_HI_MASK, count)


async def check_log(apb, log_class, code, address, count, what):
    seen = await read_log(apb, log_class)
    expected = expected_log(code, address, count)
    if seen != expected:
        names = ("CODE", "ADDR_LO", "ADDR_HI", "COUNT")
        wrong = ", ".join(f"{name} {value:#x} (expected {want:#x})"
                          for name, value, want in zip(names, seen, expected) if value != want)
        raise AssertionError(f"{what}: {NAMES[log_class]} log {wrong}")


async def check_empty(apb, log_class, what):
    seen = await read_log(apb, log_class)
    if seen != (0, 0, 0, 0):
        raise AssertionError(f"{what}: {NAMES[log_class]} log reads {[hex(value) for value in seen]}, expected "
                             f"all zero")
