"""Register offsets and fields read from the C header, so the tests use software's map."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "rk_c2c_regs.h"
DEFINE = re.compile(r"^#define\s+RK_(\w+)\s+(.+?)\s*(/\*.*)?$")
INTEGER_SUFFIX = re.compile(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]?[lL]{0,2}\b")


class HeaderError(RuntimeError):
    pass


def parse(path=HEADER):
    """Every object-like RK_ macro whose value is an integer expression, without the RK_ prefix."""
    if not path.is_file():
        raise HeaderError(f"register header {path} not found")
    values = {}
    for line in path.read_text().splitlines():
        match = DEFINE.match(line.strip())
        if not match or match.group(1).endswith("_H"):
            continue
        name, text = match.group(1), match.group(2)
        if "(" in line.split()[1]:
            continue
        expression = INTEGER_SUFFIX.sub(lambda number: number.group(1), text)
        expression = re.sub(r"\bRK_(\w+)\b", lambda macro: str(values[macro.group(1)]), expression)
        if not re.fullmatch(r"[0-9A-Fa-fx()<>+*\s|-]+", expression):
            continue
        values[name] = eval(expression, {"__builtins__": {}})
    if not values:
        raise HeaderError(f"no register definitions parsed from {path}")
    return values


class Header:
    """Attribute access to the parsed header: H.REG_CONTROL is RK_REG_CONTROL."""

    def __init__(self, values):
        self.values = values

    def __getattr__(self, name):
        try:
            return self.values[name]
        except KeyError:
            raise HeaderError(f"RK_{name} is not defined in {HEADER.name}") from None

    def log_code(self, log_class):
        return self.REG_LOG_BASE + self.REG_LOG_STRIDE * log_class


H = Header(parse())
