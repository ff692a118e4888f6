"""Register offsets and fields as software sees them in sw/rk_c2c_regs.h."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "rk_c2c_regs.h"
DEFINE = re.compile(r"^\s*#define\s+RK_(\w+)\s+(.+?)\s*(?://.*|/\*.*)?$")
NUMBER = r"(0x[0-9A-Fa-f]+|\d+)[uUlL]*"
PLAIN = re.compile(NUMBER + "$")
SHIFT = re.compile(r"\(\s*" + NUMBER + r"\s*<<\s*" + NUMBER + r"\s*\)$")


def parse(path=HEADER):
    """Every RK_ define whose value is a plain number or a shift of one."""
    values = {}
    for text in path.read_text().splitlines():
        match = DEFINE.match(text)
        if not match:
            continue
        value = match.group(2)
        plain = PLAIN.match(value)
        shift = SHIFT.match(value)
        if plain:
            values[match.group(1)] = int(plain.group(1), 0)
        elif shift:
            values[match.group(1)] = int(shift.group(1), 0) << int(shift.group(2), 0)
    return values


class Registers:
    """Named access to one agent's registers through a cocotbext-apb master."""

    def __init__(self, apb, values=None):
        self.apb = apb
        self.values = parse() if values is None else values

    def offset(self, name):
        key = f"REG_{name}"
        if key not in self.values:
            raise AssertionError(f"register {name} is not defined in sw/rk_c2c_regs.h (RK_{key})")
        return self.values[key]

    def field(self, name, specified):
        """A field's value from the header, or as the specification gives it where the header has none."""
        return self.values.get(name, specified)

    async def read(self, name):
        return await self.read_offset(self.offset(name))

    async def read_offset(self, offset):
        value = await self.apb.read(offset)
        return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)

    async def write(self, name, value):
        await self.apb.write(self.offset(name), int(value).to_bytes(4, "little"))
