#!/usr/bin/env python3
"""Grid synchronisation: compare the compiled table and bank with the documents"""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

# step_t fields from the most significant bit down
STEP_LAYOUT = (
    ("mac", 1), ("start", 1), ("a_src", 2), ("a_idx", 6), ("b_src", 2),
    ("b_idx", 6), ("b_imm", 18), ("shift_ext", 1), ("shift", 5), ("wb", 1),
    ("wb_idx", 6), ("lim", 4), ("pred_en", 1), ("pred_pol", 1),
    ("pred_idx", 4), ("flag_mode", 2), ("flag_idx", 3),
)
A_SRC = {"reg": 0, "ext": 1, "bank": 2, "one": 3}
B_SRC = {"imm": 0, "bank": 1, "reg": 2, "ext": 3}
FORMAT_MASK = {"Q12.20": 0xFFFFFFFF, "count": 0x0000FFFF}

failures = 0


def fail(message):
    global failures
    failures += 1
    if failures <= 20:
        print(f"  {message}")


def table_rows(text, label):
    """Rows of the reST simple table that follows a label, as lists of cells."""
    lines = text[text.index(f".. _{label}:"):].splitlines()
    rules = [n for n, line in enumerate(lines) if re.fullmatch(r"=+( +=+)*", line)]
    starts = [m.start() for m in re.finditer(r"=+", lines[rules[0]])]
    rows = []
    for line in lines[rules[1] + 1:rules[2]]:
        if not line.strip():
            continue
        cells = []
        for index, start in enumerate(starts):
            end = starts[index + 1] if index + 1 < len(starts) else len(line)
            cells.append(line[start:end].strip())
        rows.append(cells)
    return rows


def encode(fields):
    word = 0
    for name, width in STEP_LAYOUT:
        word = (word << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return word


def register(text):
    match = re.fullmatch(r"r(\d+)", text)
    if not match:
        raise ValueError(f"bad register {text!r}")
    return int(match.group(1))


def parse_step(cells):
    step, op, a, b, shift, dest, clamp, predicate, flag = cells[:9]
    if op == "nop":
        return {}
    fields = {"mac": 1, "start": int(op == "start")}
    if a == "one":
        fields["a_src"] = A_SRC["one"]
    elif a.startswith("r"):
        fields["a_src"], fields["a_idx"] = A_SRC["reg"], register(a)
    else:
        kind, index = a.split()
        fields["a_src"], fields["a_idx"] = A_SRC[kind], int(index)
    kind, value = b.split()
    fields["b_src"] = B_SRC[kind]
    if kind == "imm":
        fields["b_imm"] = int(value)
    elif kind == "reg":
        fields["b_idx"] = register(value)
    else:
        fields["b_idx"] = int(value)
    if shift == "frame":
        fields["shift_ext"] = 1
    else:
        fields["shift"] = int(shift)
    if dest != "-":
        fields["wb"], fields["wb_idx"] = 1, register(dest)
    if clamp != "-":
        fields["lim"] = int(clamp)
    if predicate != "-":
        match = re.fullmatch(r"([cf])(\d)\s*=\s*([01])", predicate)
        fields["pred_en"] = 1
        fields["pred_idx"] = int(match.group(2)) + (8 if match.group(1) == "c" else 0)
        fields["pred_pol"] = int(match.group(3))
    if flag != "-":
        match = re.fullmatch(r"clamp f(\d)", flag)
        fields["flag_mode"], fields["flag_idx"] = 1, int(match.group(1))
    return fields


def main():
    build = Path(sys.argv[1])
    dumps = sorted(build.glob("run*/sync_table.log"))
    if not dumps:
        print("no sync_table.log in the build folder")
        return 1
    compiled = {"S": {}, "K": {}, "R": {}}
    for line in dumps[0].read_text().split("\n"):
        if line:
            kind, index, *values = line.split()
            compiled[kind][int(index)] = [int(v, 16) for v in values]

    print("check: schedule table of doc/sync.rst against SYNC_TABLE")
    text = (ROOT / "doc" / "sync.rst").read_text()
    count = int(re.search(r"table of (\d+) steps", text).group(1))
    if count != len(compiled["S"]):
        fail(f"document says {count} steps, SYNC_N_STEPS is {len(compiled['S'])}")
    documented = {}
    for cells in table_rows(text, "sync-schedule"):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", cells[0])
        low, high = int(match.group(1)), int(match.group(2) or match.group(1))
        for step in range(low, high + 1):
            if step in documented:
                fail(f"step {step} appears twice")
            documented[step] = encode(parse_step(cells))
    for step in range(len(compiled["S"])):
        if step not in documented:
            fail(f"step {step} missing from the document")
        elif documented[step] != compiled["S"][step][0]:
            fail(f"step {step}: document {documented[step]:016x}, table {compiled['S'][step][0]:016x}")
    print(f"  {len(documented)} steps compared")

    print("check: bank of doc/regs_sync.rst against SYNC_BANK_RESET and SYNC_BANK_WMASK")
    rows = table_rows((ROOT / "doc" / "regs_sync.rst").read_text(), "sync-bank")
    if len(rows) != len(compiled["K"]):
        fail(f"document lists {len(rows)} words, SYNC_BANK_WORDS is {len(compiled['K'])}")
    for cells in rows:
        word, fmt, reset = int(cells[0]), cells[2], int(cells[3].replace("_", ""), 16)
        mask = FORMAT_MASK.get(fmt, 0x3FFFF)
        got_reset, got_mask = compiled["K"].get(word, (None, None))
        if got_reset != reset:
            fail(f"bank word {word}: document reset {reset:08x}, package {got_reset}")
        if got_mask != mask:
            fail(f"bank word {word}: mask of {fmt} is {mask:08x}, package {got_mask}")
    print(f"  {len(rows)} words compared")

    print("check: register reset values of doc/sync.rst against SYNC_REG_RESET")
    resets = {34: 0x00100000, 35: 0x10000000, 40: 0x00010000, 42: 0x00010000}
    for index in range(len(compiled["R"])):
        got = compiled["R"][index][0]
        if got != resets.get(index, 0):
            fail(f"register r{index} resets to {got:08x}, document {resets.get(index, 0):08x}")

    if failures:
        print(f"sync documents: {failures} mismatches")
        return 1
    print("sync documents: match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
