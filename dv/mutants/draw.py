#!/usr/bin/env python3
"""Draw RTL lines for mutants and append them to the mutant table.

Lines are drawn with shuf, whose random source is a fixed byte stream
expanded by SHA-256 from RANDOM_SOURCE_SEED, so a draw can be repeated.
Half the rows come from control lines and half from data lines. A later
draw only adds rows and never picks a line that the table already holds.
"""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "group", "state", "reason"]
RANDOM_SOURCE_SEED = b"rapakivi-c2c mutant draw"
RANDOM_SOURCE_BYTES = 1 << 20

# Fault operators, tried in this order; each is (name, pattern, replacement)
OPERATORS = [
    ("equal-to-unequal", r"==", lambda match: "!="),
    ("unequal-to-equal", r"!=", lambda match: "=="),
    ("and-to-or", r"&&", lambda match: "||"),
    ("or-to-and", r"\|\|", lambda match: "&&"),
    ("bitand-to-bitor", r"(?<=[\w\)\]]) & (?=[\w\(~!{])", lambda match: " | "),
    ("bitor-to-bitand", r"(?<=[\w\)\]]) \| (?=[\w\(~!{])", lambda match: " & "),
    ("plus-to-minus", r"(?<=[\w\)\]]) \+ (?=[\w\(])", lambda match: " - "),
    ("minus-to-plus", r"(?<=[\w\)\]]) - (?=[\w\(])", lambda match: " + "),
    ("reset-value-flip", r"<= 1'b([01]);", lambda match: "<= 1'b%d;" % (1 - int(match.group(1)))),
    ("condition-inverted", r"\bif \((.*)\) begin", lambda match: "if (!(%s)) begin" % match.group(1)),
    ("constant-plus-one", r"(\d+)'d(\d+)", lambda match: "%s'd%d" % (match.group(1), int(match.group(2)) + 1)),
    ("bit-index-changed", r"\[(\d+)\]", lambda match: "[%d]" % (int(match.group(1)) + 1 if match.group(1) == "0" else int(match.group(1)) - 1)),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|\?|==|!=|&&|\|\||valid|ready|state|count|pointer|credit|grant|request|_en\b|enable|full|empty|advance|load")
SKIP_LINE = re.compile(r"^\s*(//|`|localparam|parameter|input|output|inout|wire\s*\[|reg\s*\[|wire\s+\w+;|reg\s+\w+;|module|endmodule|genvar|function|endfunction)")


def random_source(path):
    """Write the fixed byte stream that shuf reads as its random source."""
    with open(path, "wb") as handle:
        block = RANDOM_SOURCE_SEED
        written = 0
        counter = 0
        while written < RANDOM_SOURCE_BYTES:
            block = hashlib.sha256(block + counter.to_bytes(8, "little")).digest()
            handle.write(block)
            written += len(block)
            counter += 1


def mutate(text, choice):
    """Return (operator, old, new) for a line, or None where no operator applies."""
    candidates = []
    for name, pattern, replace in OPERATORS:
        match = re.search(pattern, text)
        if match:
            start, end = match.span()
            window_start = max(0, start - 12)
            window_end = min(len(text), end + 12)
            old = text[window_start:window_end]
            new = text[window_start:start] + replace(match) + text[end:window_end]
            if old != new and "\t" not in old and text.count(old) == 1:
                candidates.append((name, old, new))
    if not candidates:
        return None
    return candidates[choice % len(candidates)]


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def expand_list(path, seen=None):
    """The source files that a .f list names, following nested lists."""
    seen = seen if seen is not None else set()
    files = set()
    path = ROOT / path
    if not path.exists() or path in seen:
        return files
    seen.add(path)
    for word in path.read_text().split():
        if word.endswith(".f"):
            files |= expand_list(word, seen)
        elif word.endswith((".v", ".sv")):
            files.add(word)
    return files


def group_for(file_name):
    """The smallest declared test group whose files hold file_name."""
    best = None
    for tests_mk in sorted(ROOT.glob("dv/**/tests.mk")):
        text = tests_mk.read_text()
        declared = set(" ".join(re.findall(r"^TEST_GROUPS\s*\+=\s*(.*)$", text, re.MULTILINE)).split())
        variables = dict(re.findall(r"^(\w+)\s*:?=\s*(.*)$", text, re.MULTILINE))
        for group, files in re.findall(r"^(\w+)_FILES\s*:?=\s*(.*)$", text, re.MULTILINE):
            if group not in declared:
                continue
            files = re.sub(r"\$\((\w+)\)", lambda match: variables.get(match.group(1), ""), files)
            sources = set()
            for word in files.split():
                sources |= expand_list(word) if word.endswith(".f") else {word}
            if file_name in sources and (best is None or len(sources) < best[1]):
                best = (group, len(sources))
    return best[0] if best else ""


def draw(lines, count, source):
    """Pick count lines with shuf from a list of (file, number, text)."""
    if not lines or count <= 0:
        return []
    listing = "\n".join("%s\t%d" % (file_name, number) for file_name, number, _ in lines) + "\n"
    result = subprocess.run(
        ["shuf", "--random-source=%s" % source, "-n", str(count)],
        input=listing, capture_output=True, text=True, check=True)
    picked = set(tuple(line.split("\t")) for line in result.stdout.splitlines())
    order = [entry for entry in lines if (entry[0], str(entry[1])) in picked]
    return sorted(order, key=lambda entry: result.stdout.index("%s\t%d\n" % (entry[0], entry[1])))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="unit folders under rtl/, such as link or device")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--files", nargs="+", help="draw only from these files of the units, for units that join later")
    args = parser.parse_args()

    rows = read_table()
    taken = set((row["file"], row["line"]) for row in rows)
    control = []
    data = []
    for unit in args.units:
        folder = ROOT / "rtl" / unit
        if not folder.is_dir():
            sys.exit("no unit folder rtl/%s" % unit)
        for path in sorted(folder.glob("*.v")):
            file_name = str(path.relative_to(ROOT))
            if args.files and file_name not in args.files:
                continue
            in_function = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                # Constant functions and generate conditions only shape the structure
                if re.match(r"\s*function\b", text):
                    in_function = True
                if re.match(r"\s*endfunction\b", text):
                    in_function = False
                    continue
                if in_function or "begin :" in text:
                    continue
                if SKIP_LINE.match(text) or (file_name, str(number)) in taken:
                    continue
                if mutate(text, 0) is None:
                    continue
                (control if CONTROL_WORDS.search(text) else data).append((file_name, number, text))

    with tempfile.TemporaryDirectory() as folder:
        source = str(Path(folder) / "random_source")
        random_source(source)
        control_count = (args.count + 1) // 2
        picked = draw(control, control_count, source)
        picked += draw(data, args.count - len(picked), source)
        if len(picked) < args.count:
            picked += draw([entry for entry in control if entry not in picked], args.count - len(picked), source)

    next_id = 1 + max([int(row["id"].lstrip("m")) for row in rows] + [0])
    added = []
    for index, (file_name, number, text) in enumerate(picked):
        operator, old, new = mutate(text, next_id + index)
        added.append("\t".join([
            "m%03d" % (next_id + index), file_name, str(number), old, new,
            group_for(file_name), "open", ""]))
    with TABLE.open("a") as handle:
        for line in added:
            handle.write(line + "\n")
    print("added %d rows to %s" % (len(added), TABLE.relative_to(ROOT)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
