#!/usr/bin/env python3
# Register map against the Interface page and the header
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
DOC = ROOT / "doc"
HEADER = ROOT / "sw" / "imb_regs.h"
N_WORDS = 1024
FULL = 0xFFFF_FFFF

# Carrier, tick and live comparator fields change by themselves, so a read
# before and after a write need not agree on them.
LIVE_FIELDS = {"CARRIER", "RISING", "TICK", "OUTER_PHASE", "LENGTH"}
LIVE_WORDS = {"PROT_ACTIVE", "PROT_CMP", "GLB_STAT"}

# An apex seen at the pins through o_sync and the commit copy may sit a few
# clocks apart, but never a whole half period.
APEX_SLACK = 8

failures = []


def log(text):
    print(f"[top_regmap] {text}", flush=True)


def fail(case):
    failures.append(case)
    log(f"MISMATCH {case}")


class ParseError(Exception):
    pass


# Read the pages


def page_lines(name):
    path = DOC / name
    if not path.is_file():
        raise ParseError(f"missing page {name}")
    return path.read_text().splitlines()


def page_title(lines):
    for index in range(len(lines) - 1):
        if lines[index].strip() and re.fullmatch(r"[=\-~^]{3,}", lines[index + 1].strip()):
            return lines[index].strip()
    raise ParseError("page without a title")


def number(text, where):
    """Turn a reset entry of a table into an integer."""
    text = text.strip().replace("``", "")
    if re.fullmatch(r"0x[0-9A-Fa-f_]+", text):
        return int(text.replace("_", ""), 16)
    if re.fullmatch(r"\d{1,3}(,\d{3})*|\d+", text):
        return int(text.replace(",", ""))
    raise ParseError(f"{where}: cannot read the value '{text}'")


def list_tables(lines, page):
    """Every list-table of a page as (title, header, rows, line) with the
    cells of each row joined into one string."""
    tables = []
    index = 0
    while index < len(lines):
        match = re.match(r"(\s*)\.\. list-table::\s*(.*)", lines[index])
        if not match:
            index += 1
            continue
        indent = len(match.group(1))
        title = match.group(2).strip()
        start = index + 1
        index += 1
        rows = []
        header_rows = 0
        while index < len(lines):
            line = lines[index]
            if line.strip() and len(line) - len(line.lstrip()) <= indent:
                break
            option = re.match(r"\s*:header-rows:\s*(\d+)", line)
            if option:
                header_rows = int(option.group(1))
            elif re.match(r"\s*\* - ", line):
                rows.append([line.split("* - ", 1)[1].strip()])
            elif re.match(r"\s*- ", line) and rows:
                rows[-1].append(line.split("- ", 1)[1].strip())
            elif line.strip() and not line.strip().startswith(":"):
                if not rows:
                    raise ParseError(f"{page} line {index + 1}: text before the first row")
                rows[-1][-1] += " " + line.strip()
            index += 1
        if header_rows != 1:
            raise ParseError(f"{page} line {start}: list-table without one header row")
        tables.append((title, rows[0], rows[1:], start))
    return tables


def simple_tables(lines, page):
    """Every simple table (rows between lines of = signs)."""
    tables = []
    index = 0
    while index < len(lines):
        if not re.fullmatch(r"=+( +=+)+", lines[index].strip()):
            index += 1
            continue
        border = lines[index]
        spans = [(m.start(), m.end()) for m in re.finditer(r"=+", border)]
        start = index + 1
        rows = []
        borders = 1
        index += 1
        while index < len(lines) and borders < 3:
            line = lines[index]
            if line.strip() == border.strip():
                borders += 1
            elif line.strip():
                cells = []
                for column, (left, right) in enumerate(spans):
                    end = len(line) if column == len(spans) - 1 else spans[column + 1][0]
                    if column < len(spans) - 1 and line[end - 1:end].strip():
                        raise ParseError(f"{page} line {index + 1}: text runs across a column border")
                    cells.append(line[left:end].strip())
                rows.append(cells)
            index += 1
        if borders != 3:
            raise ParseError(f"{page} line {start}: simple table without its closing border")
        tables.append((rows[0], rows[1:], start))
    return tables


def included_pages():
    lines = page_lines("interface.rst")
    pages = [match.group(1) for match in (re.match(r"\.\. include:: (\S+)", l) for l in lines) if match]
    if not pages:
        raise ParseError("the Interface page includes no register pages")
    return pages


# Build the expected map


class Field:
    def __init__(self, msb, lsb, name, access):
        self.msb, self.lsb, self.name, self.access = msb, lsb, name, access

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb


class Word:
    def __init__(self, addr, name, access, reset, fields, source):
        self.addr, self.name, self.access, self.reset = addr, name, access, reset
        self.fields, self.source = fields, source
        self.zero_bits = 0
        self.clamp = None
        self.bank = None

    @property
    def used(self):
        if not self.fields:
            return FULL
        mask = 0
        for field in self.fields:
            mask |= field.mask
        return mask

    def mask_of(self, access):
        mask = 0
        for field in self.fields:
            if field.access == access:
                mask |= field.mask
        return mask

    @property
    def wmask(self):
        if self.access == "RW":
            return self.used
        if self.access == "see bits":
            return self.mask_of("RW")
        return 0

    @property
    def pulse(self):
        return self.mask_of("W1P") if self.access == "see bits" else 0

    def live_mask(self):
        if self.name in LIVE_WORDS:
            return FULL
        mask = 0
        for field in self.fields:
            if field.name.upper() in LIVE_FIELDS:
                mask |= field.mask
        return mask


def parse_fields(contents, where, default_access):
    """Bit fields named in the contents cell of a register table."""
    text = contents.replace("``", "`")

    # take out the reserved bits that a sentence names
    zero_bits = 0
    for sentence in re.findall(r"Bits ((?:\[[\d:]+\](?:,| and|\s)*)+) read 0\.", text):
        for msb, lsb in re.findall(r"\[(\d+)(?::(\d+))?\]", sentence):
            lsb = lsb or msb
            zero_bits |= ((1 << (int(msb) - int(lsb) + 1)) - 1) << int(lsb)
    text = re.sub(r"Bits (?:\[[\d:]+\](?:,| and|\s)*)+ read 0\.", "", text)

    # one byte per slot names no range per byte
    if "one byte per slot" in text:
        return [Field(8 * k + 7, 8 * k, "", default_access) for k in range(4)], zero_bits

    fields = []
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\)?\s*(`\w+`)?", text):
        msb = int(match.group(1))
        lsb = int(match.group(2)) if match.group(2) else msb
        name = (match.group(3) or "").strip("`")
        if msb > 31 or lsb > msb:
            raise ParseError(f"{where}: bad bit range [{match.group(1)}:{match.group(2)}]")
        tail = text[match.end():match.end() + 80]
        access = default_access
        marker = re.match(r"\s*\((RW|W1P|RO)\)", tail)
        if marker:
            access = marker.group(1)
        fields.append(Field(msb, lsb, name, access))

    # a list such as "[8] A, [9] B and [10] C (RW)" gives its access once
    if default_access == "see bits":
        for index in range(len(fields) - 1, -1, -1):
            if fields[index].access == "see bits":
                later = [f.access for f in fields[index + 1:] if f.access != "see bits"]
                fields[index].access = later[0] if later else "RW"
    for first in range(len(fields)):
        for second in range(first + 1, len(fields)):
            if fields[first].mask & fields[second].mask:
                raise ParseError(f"{where}: fields {fields[first].name} and {fields[second].name} overlap")
    return fields, zero_bits


def expand_range(cell, where):
    """An address or name cell that names a run of words."""
    cell = cell.replace("``", "")
    match = re.fullmatch(r"(\S+) to (\S+)", cell.strip())
    return (match.group(1), match.group(2)) if match else (cell.strip(), None)


def config_words(page):
    """Words of the register tables of one included page."""
    lines = page_lines(page)
    title = page_title(lines)
    words = []
    for _, header, rows, line in list_tables(lines, page):
        if header[:4] != ["Address", "Name", "Access", "Reset"]:
            continue
        for row in rows:
            where = f"{page} line {line}, row {row[0]}"
            if len(row) != 5:
                raise ParseError(f"{where}: {len(row)} cells, expected 5")
            first, last = expand_range(row[0], where)
            name_first, name_last = expand_range(row[1], where)
            access = row[2].strip()
            if access not in ("RW", "RO", "W1C", "see bits"):
                raise ParseError(f"{where}: unknown access '{access}'")
            fields, zero_bits = parse_fields(row[4], where, access)
            addrs = [number(first, where)]
            names = [name_first]
            if last:
                end = number(last, where)
                count = (end - addrs[0]) // 4 + 1
                addrs = [addrs[0] + 4 * k for k in range(count)]
                base = re.match(r"(.*?)(\d+)$", name_first)
                if not base or not name_last or not name_last.startswith(base.group(1)):
                    raise ParseError(f"{where}: cannot expand the names {row[1]}")
                names = [f"{base.group(1)}{int(base.group(2)) + k}" for k in range(count)]
            resets = [part.strip() for part in row[3].split(",")] if last else [row[3]]
            if last and len(resets) != len(addrs):
                raise ParseError(f"{where}: {len(resets)} reset values for {len(addrs)} words")
            for addr, name, reset in zip(addrs, names, resets):
                value = None if reset.strip() in ("inputs", "none") else number(reset, where)
                word = Word(addr, name, access, value, fields, f"Interface, {title}")
                word.zero_bits = zero_bits
                clamp = re.search(r"A write above ([\d,]+) stores ([\d,]+)\.", row[4])
                if clamp:
                    word.clamp = (number(clamp.group(1), where), number(clamp.group(2), where))
                words.append(word)
    return title, words, lines


def region_bases():
    """Base and region of the register map table of the Interface page."""
    lines = page_lines("interface.rst")
    for title, header, rows, line in list_tables(lines, "interface.rst"):
        if header[:2] == ["Base", "Region"]:
            bases = {}
            for row in rows:
                first, _ = expand_range(row[0], f"interface.rst line {line}")
                bases[row[1]] = number(first, f"interface.rst line {line}")
            return bases
    raise ParseError("interface.rst: no register map table")


# Bank words use 32, 18 or 16 bits by format, as each bank page says.
def format_mask(fmt, where):
    if fmt == "Q12.20":
        return FULL
    if fmt == "count":
        return 0xFFFF
    if re.fullmatch(r"Q-?\d+\.\d+", fmt):
        return 0x3FFFF
    raise ParseError(f"{where}: unknown format '{fmt}'")


def bank_words(page, bases):
    lines = page_lines(page)
    title = page_title(lines)
    text = " ".join(lines)
    found = re.search(r"at (0x[0-9A-F]+) \(pending copy\)|pending copy at (0x[0-9A-F]+)", text)
    if not found:
        raise ParseError(f"{page}: no pending copy address in the text")
    pending = int(found.group(1) or found.group(2), 16)
    region = [name for name, base in bases.items() if base == pending and "coefficient bank, pending" in name]
    if len(region) != 1:
        raise ParseError(f"{page}: the register map has no pending bank at 0x{pending:03X}")
    unit = region[0].split()[0]
    active = re.search(r"(0x[0-9A-F]+) \(active copy\)|active copy, which the modulator\s+reads, is at (0x[0-9A-F]+)", text)
    if not active:
        raise ParseError(f"{page}: no active copy address in the text")
    active = int(active.group(1) or active.group(2), 16)
    words = []
    for header, rows, line in simple_tables(lines, page):
        if header[:4] != ["Word", "Name", "Format", "Reset"]:
            continue
        if "A Q12.20 word uses all 32 bits" not in text or "bits 17:0" not in text:
            raise ParseError(f"{page}: the width rule of the bank words is not stated")
        for row in rows:
            where = f"{page} line {line}, word {row[0]}"
            if not re.fullmatch(r"\d+", row[0]):
                raise ParseError(f"{where}: cannot read the word number")
            fmt = row[2]
            if fmt == "count" and "a count uses bits 15:0" not in text:
                raise ParseError(f"{where}: count word without the rule for counts")
            mask = format_mask(fmt, where)
            word = Word(pending + 4 * int(row[0]), row[1].strip("`"), "RW", number(row[3], where),
                        [Field(mask.bit_length() - 1, 0, row[1].strip("`"), "RW")], f"Interface, {title}")
            word.bank = (unit, int(row[0]), active - pending, fmt)
            words.append(word)
    for _, header, rows, line in list_tables(lines, page):
        if header[:4] != ["Offset", "Name", "Bits", "Reset"]:
            continue
        for row in rows:
            where = f"{page} line {line}, offset {row[0]}"
            bits = re.fullmatch(r"(\d+):(\d+)", row[2])
            if not bits or bits.group(2) != "0":
                raise ParseError(f"{where}: cannot read the bits '{row[2]}'")
            offset = number(row[0], where)
            msb = int(bits.group(1))
            word = Word(pending + offset, row[1].strip("`"), "RW", number(row[3], where),
                        [Field(msb, 0, row[1].strip("`"), "RW")], f"Interface, {title}")
            word.bank = (unit, offset // 4, active - pending, row[4])
            words.append(word)
    if not words:
        raise ParseError(f"{page}: no bank table")
    if [word.bank[1] for word in words] != list(range(len(words))):
        raise ParseError(f"{page}: the bank words are not numbered 0 to {len(words) - 1}")
    return unit, title, words


def active_copies(words):
    copies = []
    for word in words:
        copy = Word(word.addr + word.bank[2], word.name, "RO", word.reset, word.fields, word.source)
        copy.bank = word.bank
        copy.pending = word
        copies.append(copy)
    return copies


def build_map():
    bases = region_bases()
    words = []
    banks = {}
    extra = {}
    for page in included_pages():
        lines = page_lines(page)
        has_words = any(h[:4] == ["Address", "Name", "Access", "Reset"] for _, h, _, _ in list_tables(lines, page))
        if has_words:
            title, page_words, _ = config_words(page)
            words += page_words
            if page_words and page_words[0].name == "PWM_CFG0":
                text = " ".join(lines)
                match = re.search(r"From the release to the first apex the carrier counts\s+up from 0, and the upper "
                                  r"half of ``PWM_STAT0`` reads (0x[0-9A-F_]+)", text)
                if not match:
                    raise ParseError(f"{page}: no value of PWM_STAT0 between the release and the first apex")
                extra["pwm_stat0_run"] = number(match.group(1), page)
        if any(h[:4] == ["Word", "Name", "Format", "Reset"] for h, _, _ in simple_tables(lines, page)) or any(
                h[:4] == ["Offset", "Name", "Bits", "Reset"] for _, h, _, _ in list_tables(lines, page)):
            unit, title, page_words = bank_words(page, bases)
            banks[unit] = page_words
            words += page_words + active_copies(page_words)
    by_addr = {}
    for word in words:
        if word.addr in by_addr:
            raise ParseError(f"address 0x{word.addr:03X} documented twice ({by_addr[word.addr].name}, {word.name})")
        if word.reset is not None and word.reset & ~word.used & FULL:
            fail(f"{cite(word)}: reset 0x{word.reset:08X} sets bits outside the fields of the same table row")
        by_addr[word.addr] = word
    return bases, by_addr, banks, extra


def cite(word):
    return f"{word.source}, {word.name}"


# Judge the run


def read_log(build):
    path = build / "run1" / "regmap.log"
    if not path.is_file():
        raise ParseError(f"no register log at {path}")
    records = []
    for number_, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "mask" and len(parts) == 9:
            records.append(("mask", int(parts[1], 16), int(parts[2], 16), int(parts[3]), int(parts[4], 16),
                            int(parts[5], 16), int(parts[6]), int(parts[7], 16), int(parts[8])))
        elif len(parts) == 6 and parts[1] in ("R", "W"):
            records.append((parts[0], parts[1], int(parts[2], 16), int(parts[3], 16), int(parts[4]), int(parts[5])))
        elif parts[0] == "valley" and len(parts) == 2:
            records.append(("valley", int(parts[1])))
        elif parts[:3] == ["request", "after", "valley"] and len(parts) == 4:
            records.append(("request", int(parts[3])))
        elif parts[0] == "end" and len(parts) == 2:
            records.append(("end", int(parts[1])))
        else:
            raise ParseError(f"register log line {number_}: cannot read '{line}'")
    if not records or records[-1][0] != "end":
        raise ParseError("the register log has no end line")
    return records


def expect_after(word, pattern, old):
    """Read-back of a word after a write of pattern, by its access type."""
    if word.access == "W1C":
        return None
    if word.access == "RO":
        return old
    wmask = word.wmask
    value = pattern & wmask
    if word.clamp:
        field = word.fields[0]
        raw = (value & field.mask) >> field.lsb
        if raw > word.clamp[0]:
            value = (value & ~field.mask) | (word.clamp[1] << field.lsb)
    return value | (word.reset & ~wmask & ~word.pulse & FULL)


def check_reset(records, words, extra, t_half, max_dead):
    log("reset values")
    hold = [r for r in records if r[0] == "hold"]
    resets = [r for r in records if r[0] == "reset"]
    if len(resets) != N_WORDS or len(hold) != 1:
        raise ParseError(f"the log holds {len(resets)} reset reads and {len(hold)} hold reads")
    checked = 0
    for tag, kind, addr, data, err, clock in hold + resets:
        word = words.get(addr)
        if word is None:
            if err != 1 or data != 0:
                fail(f"0x{addr:03X} (not in the Interface page): read after reset gave PSLVERR {err} and "
                     f"0x{data:08X}, expected PSLVERR and 0 (Registers, APB transfers)")
            continue
        if err:
            fail(f"0x{addr:03X} {word.name}: read after reset answered PSLVERR ({cite(word)})")
            continue
        expected = word.reset
        source = cite(word)
        if word.name == "PWM_STAT0" and tag == "reset":
            # compare the upper half only, because the carrier counts from the release
            expected = extra["pwm_stat0_run"] << 16
            data &= 0xFFFF_0000
            source += ", upper half from the release to the first apex"
        if tag == "hold" and clock >= max_dead:
            raise ParseError(f"{word.name} was read {clock} clocks after the release, after the internal reset")
        if tag == "reset" and word.access in ("RO", "W1C") and not word.bank and clock >= t_half:
            raise ParseError(f"{word.name} was read {clock} clocks after the release, after the first apex")
        if expected is None:
            if data & word.zero_bits:
                fail(f"0x{addr:03X} {word.name}: bits 0x{word.zero_bits:08X} read 0x{data & word.zero_bits:08X}, "
                     f"documented as 0 ({source})")
            continue
        checked += 1
        if data != expected:
            copy = "active copy of " if getattr(word, "pending", None) else ""
            fail(f"0x{addr:03X} {copy}{word.name}: reset 0x{expected:08X} ({source}), read 0x{data:08X}"
                 f"{field_diff(word, expected, data)}")
    log(f"  {checked} documented reset values, {N_WORDS - len(words)} unmapped words read")


def field_diff(word, expected, seen):
    names = [f"{f.name or 'bits'} [{f.msb}:{f.lsb}] {(expected & f.mask) >> f.lsb} -> {(seen & f.mask) >> f.lsb}"
             for f in word.fields if (expected ^ seen) & f.mask]
    other = (expected ^ seen) & ~word.used & FULL
    if other:
        names.append(f"undocumented bits 0x{other:08X}")
    return f" (differs in {', '.join(names)})" if names else ""


def check_masks(records, words, chip):
    log("write masks and access types")
    probes = [r for r in records if r[0] == "mask"]
    seen_words = set()
    bad = {}
    taken_one = {}
    taken_zero = {}
    for _, addr, old, old_err, pattern, strb, werr, new, new_err in probes:
        word = words.get(addr)
        if word is None:
            fail(f"0x{addr:03X}: the chip maps a word that the Interface page does not")
            continue
        seen_words.add(addr)
        if werr or old_err or new_err:
            bad.setdefault((addr, "error"), []).append(pattern)
            continue
        if word.name in ("REC_DATA_LO", "REC_DATA_HI"):
            continue
        lanes = sum(0xFF << 8 * lane for lane in range(4) if strb >> lane & 1)
        if word.access == "W1C":
            pattern &= lanes
            if new & pattern:
                bad.setdefault((addr, "w1c"), []).append(pattern)
            if old & ~pattern & ~new & FULL:
                bad.setdefault((addr, "w0"), []).append(pattern)
            continue
        expected = expect_after(word, (pattern & lanes) | (old & ~lanes), old)
        if word.access == "RO" and word.bank:
            if new != old:
                bad.setdefault((addr, "value"), []).append((pattern, expected, new))
        elif word.access == "RO":
            # A status word may move by itself, so a bit counts as written
            # only where it followed both its walking one and its walking zero.
            if strb == 0xF and pattern and pattern & (pattern - 1) == 0 and new & pattern & ~old:
                taken_one.setdefault(addr, set()).add(pattern)
            if strb == 0xF and bin(pattern).count("1") == 31 and old & ~pattern & ~new & FULL:
                taken_zero.setdefault(addr, set()).add(~pattern & FULL)
        elif new != expected:
            bad.setdefault((addr, "value"), []).append((pattern, expected, new))
    for addr in taken_one:
        word = words[addr]
        taken = 0
        for bit in taken_one[addr] & taken_zero.get(addr, set()):
            taken |= bit
        taken &= ~word.live_mask() & FULL
        if taken:
            fail(f"0x{addr:03X} {word.name}: read-only, but bits 0x{taken:08X} follow a walking one and a walking "
                 f"zero ({cite(word)}, RO)")
    for (addr, kind), items in sorted(bad.items()):
        word = words[addr]
        if kind == "error":
            fail(f"0x{addr:03X} {word.name}: PSLVERR on {len(items)} transfers of the write test ({cite(word)}, "
                 f"{word.access})")
        elif kind == "w1c":
            fail(f"0x{addr:03X} {word.name}: a written 1 did not clear its bit ({cite(word)}, W1C)")
        elif kind == "w0":
            fail(f"0x{addr:03X} {word.name}: a written 0 cleared a bit ({cite(word)}, W1C)")
        else:
            seen_mask = chip.get((addr, "wmask"), 0)
            pattern, expected, new = items[0]
            kind_text = "read-only word changed" if word.access == "RO" else "write mask"
            documented = word.wmask if word.access != "RO" else 0
            fail(f"0x{addr:03X} {word.name} ({kind_text}): write mask 0x{documented:08X} ({cite(word)}), "
                 f"all ones and all zeros show 0x{seen_mask:08X}; first of {len(items)} differences: wrote 0x{pattern:08X}, "
                 f"expected 0x{expected:08X}, read 0x{new:08X}")
    missing = [a for a in words if a not in seen_words]
    for addr in missing:
        fail(f"0x{addr:03X} {words[addr].name}: documented but not mapped at the pins, so its write test did not run")
    log(f"  {len(probes)} probes on {len(seen_words)} words")


def check_unaligned(records, words):
    log("unaligned addresses")
    reads = {}
    for tag, kind, addr, data, err, clock in (r for r in records if r[0] == "unaligned"):
        reads.setdefault(addr & ~3, {})[addr & 3] = (data, err)
    if not reads:
        raise ParseError("the log has no unaligned reads")
    for base, by_offset in sorted(reads.items()):
        word = words.get(base)
        if word is None or sorted(by_offset) != [0, 1, 2, 3]:
            raise ParseError(f"unaligned reads of 0x{base:03X} are incomplete")
        aligned = by_offset[0][0]
        live = word.live_mask() if word.access in ("RO", "W1C") and not word.bank else 0
        for offset in (1, 2, 3):
            data, err = by_offset[offset]
            if err or (data ^ aligned) & ~live & FULL:
                fail(f"0x{base + offset:03X} {word.name}: read 0x{data:08X} PSLVERR {err}, the word at 0x{base:03X} "
                     f"reads 0x{aligned:08X} (Registers, APB transfers: bits 1:0 are ignored)")
    log(f"  {len(reads)} words read at each byte address")


def check_unmapped(records, words):
    log("unmapped addresses and state after them")
    for tag, kind, addr, data, err, clock in (r for r in records if r[0] == "unmapped"):
        if err != 1:
            fail(f"0x{addr:03X}: {'write' if kind == 'W' else 'read'} of an unmapped address without PSLVERR "
                 f"(Registers, APB transfers)")
        if kind == "R" and data != 0:
            fail(f"0x{addr:03X}: unmapped read returned 0x{data:08X} with PSLVERR, expected 0 (Registers, APB transfers)")
    before = {r[2]: r[3] for r in records if r[0] == "before"}
    after = {r[2]: r[3] for r in records if r[0] == "after"}
    if set(before) != set(after) or not before:
        raise ParseError("the two snapshots around the unmapped accesses differ in their addresses")
    compared = 0
    for addr in before:
        word = words.get(addr)
        if word is None or word.access not in ("RW", "see bits") and not word.bank:
            continue
        compared += 1
        if before[addr] != after[addr]:
            fail(f"0x{addr:03X} {word.name}: changed from 0x{before[addr]:08X} to 0x{after[addr]:08X} across the "
                 f"unmapped accesses (Registers, APB transfers: no state change)")
    log(f"  {compared} words compared before and after")


def commit_value(addr):
    return ((addr * 0x9E37_79B1) ^ 0x5AC3_A53C) & FULL


def check_commit(records, words, t_half, status_bit):
    log("commit of every pending bank")
    pending = {a: w for a, w in words.items() if w.bank and not hasattr(w, "pending")}
    for tag, kind, addr, data, err, clock in (r for r in records if r[0] == "fill"):
        if err:
            fail(f"0x{addr:03X} {words[addr].name}: pending write refused before the commit")
    commit = [r for r in records if r[0] == "commit"]
    request = [r for r in records if r[0] == "request"]
    if len(commit) != 3 or len(request) != 1:
        raise ParseError("the log lacks the commit request")
    valley = request[0][1]
    write, ctrl, state = commit
    if write[4]:
        fail("GLB_CTRL: the commit write answered PSLVERR")
    if state[3] & 1 != 1:
        fail(f"GLB_COMMIT: PENDING reads 0 after the commit request (Registers, Commit), read 0x{state[3]:08X}")
    locked = [r for r in records if r[0] == "locked"]
    if len(locked) != 1 or locked[0][4] != 1:
        fail("pending write while the commit is pending was not refused with PSLVERR (Registers, Commit)")
    for tag, kind, addr, data, err, clock in (r for r in records if r[0] == "waiting"):
        word = words.get(addr)
        if word is None or err:
            fail(f"0x{addr:03X}: active copy not readable while the commit is pending")
        elif data != word.reset:
            fail(f"0x{addr:03X} active copy of {word.name}: 0x{data:08X} before the apex, expected the old 0x{word.reset:08X}")
    polls = [r for r in records if r[0] == "poll"]
    if not polls or polls[-1][3] & 1:
        raise ParseError("the log has no read of PENDING cleared")
    cleared = polls[-1][5]
    still = polls[-2][5] if len(polls) > 1 else write[5]
    apex = valley + t_half
    if not (apex - APEX_SLACK <= cleared and still <= apex + APEX_SLACK):
        fail(f"GLB_COMMIT: PENDING cleared between clock {still} and {cleared} after the release, expected at the "
             f"peak apex near clock {apex}, T_HALF after the valley at {valley} (Registers, Commit)")
    else:
        log(f"  PENDING cleared {cleared - valley} clocks after the valley, T_HALF is {t_half}")
    status = [r for r in records if r[0] == "applied" and r[2] == 0x010]
    if len(status) != 1 or not status[0][3] >> status_bit & 1:
        fail("GLB_STATUS: COMMIT_APPLIED not set after the commit (Registers, Commit)")
    reads = {r[2]: r[3] for r in records if r[0] == "applied" and r[2] != 0x010}
    wrong = 0
    for addr, word in sorted(pending.items()):
        expected = (commit_value(addr) & word.wmask) | (word.reset & ~word.wmask & FULL)
        active = addr + word.bank[2]
        for where, at in (("pending", addr), ("active", active)):
            if at not in reads:
                raise ParseError(f"no read of the {where} copy of {word.name} after the commit")
            if reads[at] != expected:
                wrong += 1
                fail(f"0x{at:03X} {where} copy of {word.name}: wrote 0x{commit_value(addr):08X}, expected "
                     f"0x{expected:08X} after the commit ({cite(word)}), read 0x{reads[at]:08X}")
    log(f"  {len(pending)} words committed, {wrong} wrong")


# Compare the header with the pages


def header_macros():
    if not HEADER.is_file():
        raise ParseError("no register header")
    macros = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(IMB_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", line)
        if match:
            macros[match.group(1)] = int(match.group(2), 0)
        elif line.startswith("#define") and not re.match(r"#define\s+(IMB_REGS_H|IMB_ACTIVE\()", line):
            raise ParseError(f"register header: cannot read '{line}'")
    return macros


def norm(name):
    return re.sub(r"[^A-Z0-9]", "", name.upper())


def check_header(words, bases, banks, chip):
    log("register header against the Interface page")
    macros = header_macros()
    used = set()
    start = len(failures)

    def disagree(macro, header_value, doc_value, source, chip_value=None):
        side = "the header"
        if chip_value is not None:
            if chip_value == header_value and chip_value != doc_value:
                side = "the document, or the design and the header (the chip agrees with the header)"
            elif chip_value == doc_value:
                side = "the header (the chip agrees with the document)"
        fail(f"header {macro} = {fmt(header_value)}, document {fmt(doc_value)} ({source}); {side} looks wrong")

    def take(name):
        used.add(name)
        return macros.get(name)

    # region bases
    region_names = {"GLB": "Global", "SEQ": "Sequencer", "SDM": "Measurement", "PWM": "PWM",
                    "PROT": "Protection", "OUTER_CFG": "Outer loop configuration", "REC": "Fault recorder",
                    "SYNC_BANK": "imb_sync coefficient bank", "CC_BANK": "imb_cc coefficient bank",
                    "OUTER_BANK": "imb_outer coefficient bank", "MOD_BANK": "imb_mod coefficient bank"}
    for short, region in region_names.items():
        doc = [base for name, base in bases.items() if name.startswith(region)]
        value = take(f"IMB_{short}_BASE")
        if len(doc) != 1 or value is None:
            fail(f"region {region}: header IMB_{short}_BASE {value}, document {doc}")
        elif value != doc[0]:
            disagree(f"IMB_{short}_BASE", value, doc[0], "Interface, Register map")
    offsets = {w.bank[2] for w in words.values() if w.bank}
    if take("IMB_ACTIVE_MIRROR_OFS") not in offsets or len(offsets) != 1:
        disagree("IMB_ACTIVE_MIRROR_OFS", macros.get("IMB_ACTIVE_MIRROR_OFS"), sorted(offsets), "bank pages")
    if take("IMB_REGION_WORDS") != 32:
        disagree("IMB_REGION_WORDS", macros.get("IMB_REGION_WORDS"), 32, "Registers, Address map")
    if take("IMB_BANK_WORDS") != 64:
        disagree("IMB_BANK_WORDS", macros.get("IMB_BANK_WORDS"), 64, "Registers, Address map")

    by_name = {w.name: w for w in words.values() if not hasattr(w, "pending")}

    # registers named directly
    for macro in [m for m in macros if re.fullmatch(r"IMB_(GLB_[A-Z_]+|REC_INDEX|REC_DATA_LO|REC_DATA_HI)", m)]:
        name = macro[4:]
        if name in by_name:
            used.add(macro)
            if macros[macro] != by_name[name].addr:
                disagree(macro, macros[macro], by_name[name].addr, cite(by_name[name]))
    for suffix, attr in (("_VALUE", "reset"), ("_RESET", "reset"), ("_WMASK", "wmask"), ("_PULSE", "pulse")):
        for macro in [m for m in macros if re.fullmatch(rf"IMB_GLB_[A-Z_]+{suffix}", m)]:
            name = macro[4:-len(suffix)]
            if name in by_name:
                used.add(macro)
                doc = getattr(by_name[name], attr)
                if macros[macro] != doc:
                    disagree(macro, macros[macro], doc, cite(by_name[name]), chip.get((by_name[name].addr, attr)))
    if take("IMB_REC_CTRL_PULSE") != by_name["REC_CTRL"].pulse:
        disagree("IMB_REC_CTRL_PULSE", macros.get("IMB_REC_CTRL_PULSE"), by_name["REC_CTRL"].pulse, cite(by_name["REC_CTRL"]))
    depth = re.search(r"keeps the last ([\d,]+) control ticks", " ".join(page_lines("regs_rec.rst")))
    if not depth or take("IMB_REC_DEPTH") != number(depth.group(1), "regs_rec.rst"):
        disagree("IMB_REC_DEPTH", macros.get("IMB_REC_DEPTH"), depth and depth.group(1), "Interface, Fault recorder")
    clamp = by_name["SEQ_LIMIT"].clamp
    if take("IMB_SEQ_LAT_LIMIT_MAX") != clamp[1]:
        disagree("IMB_SEQ_LAT_LIMIT_MAX", macros.get("IMB_SEQ_LAT_LIMIT_MAX"), clamp[1], cite(by_name["SEQ_LIMIT"]))

    # configuration and status words by index
    cfg_bases = {"SEQ": "SEQ", "SDM": "SDM", "PWM": "PWM", "PROT": "PROT", "OUTER": "OUTER_CFG", "REC": "REC"}
    for unit, base_name in cfg_bases.items():
        base = macros[f"IMB_{base_name}_BASE"]
        region = [w for a, w in sorted(words.items()) if base <= a < base + 0x80]
        lead = 0
        while lead < len(region) and region[lead].access in ("RW", "see bits") and region[lead].addr == base + 4 * lead:
            lead += 1
        status = 0
        while lead + status < len(region) and region[lead + status].access == "RO" and \
                region[lead + status].addr == base + 4 * (lead + status):
            status += 1
        for suffix, doc in (("_CFG_WORDS", lead), ("_STAT_WORDS", status)):
            value = take(f"IMB_{unit}{suffix}")
            if value != doc:
                disagree(f"IMB_{unit}{suffix}", value, doc, f"Interface, {region[0].source.split(', ')[1]}")
        for kind in ("CFG", "STAT"):
            index = 0
            while f"IMB_{unit}_{kind}{index}" in macros:
                macro = f"IMB_{unit}_{kind}{index}"
                addr = take(macro)
                word = words.get(addr)
                if word is None or addr != base + 4 * (index + (lead if kind == "STAT" else 0)):
                    disagree(macro, addr, base + 4 * (index + (lead if kind == "STAT" else 0)), f"region at 0x{base:03X}")
                    index += 1
                    continue
                if kind == "CFG":
                    for suffix, attr in (("_RESET", "reset"), ("_WMASK", "wmask")):
                        value = take(macro + suffix)
                        doc = getattr(word, attr)
                        if value != doc:
                            disagree(macro + suffix, value, doc, cite(word), chip.get((addr, attr)))
                index += 1

    # fields
    for macro in sorted(m for m in macros if m.endswith("_ADDR")):
        stem = macro[:-5]
        parts = {s: macros.get(stem + s) for s in ("_ADDR", "_SHIFT", "_WIDTH", "_MASK", "_RESET")}
        for s in parts:
            if parts[s] is not None:
                used.add(stem + s)
        check_header_field(stem, parts, words, disagree, chip)

    # every named field of the pages in the header
    header_fields = set()
    for macro in macros:
        if macro.endswith("_ADDR") and macro[:-5] + "_SHIFT" in macros:
            stem = macro[:-5]
            header_fields.add((macros[macro], macros[stem + "_SHIFT"], macros[stem + "_WIDTH"]))
    for word in words.values():
        if word.bank:
            continue
        for field in word.fields:
            if field.name and (word.addr, field.lsb, field.msb - field.lsb + 1) not in header_fields:
                fail(f"header has no field for {word.name}.{field.name} [{field.msb}:{field.lsb}] ({cite(word)}); "
                     f"the header lacks it")

    # bank words by index and by name
    for unit, page_words in banks.items():
        short = unit[4:].upper()
        value = take(f"IMB_{short}_BANK_WORDS")
        if value != len(page_words):
            disagree(f"IMB_{short}_BANK_WORDS", value, len(page_words), page_words[0].source)
        for word in page_words:
            index = word.bank[1]
            macro = f"IMB_{short}_BANK{index}"
            if macro not in macros:
                fail(f"header has no {macro} for {word.name} ({cite(word)})")
                continue
            if take(macro) != word.addr:
                disagree(macro, macros[macro], word.addr, cite(word))
            for suffix, attr in (("_RESET", "reset"), ("_WMASK", "wmask")):
                doc = getattr(word, attr)
                if take(macro + suffix) != doc:
                    disagree(macro + suffix, macros.get(macro + suffix), doc, cite(word), chip.get((word.addr, attr)))
        extra = [m for m in macros if re.fullmatch(rf"IMB_{short}_BANK\d+", m) and int(m.rsplit("BANK", 1)[1]) >= len(page_words)]
        for macro in extra:
            used.update({macro, macro + "_RESET", macro + "_WMASK"})
            fail(f"header {macro} at 0x{macros[macro]:03X} is beyond the {len(page_words)} words of {page_words[0].source}")
        for macro in [m for m in macros if m.startswith(f"IMB_{short}_W_")]:
            used.add(macro)
            named = [w for w in page_words if norm(w.name) == norm(macro[len(f"IMB_{short}_W_"):])]
            if len(named) != 1:
                fail(f"header {macro} names no word of {page_words[0].source}")
            elif macros[macro] != named[0].addr:
                disagree(macro, macros[macro], named[0].addr, cite(named[0]))

    left = sorted(set(macros) - used)
    if left:
        fail(f"header macros that the check does not understand: {', '.join(left)}")
    log(f"  {len(macros)} macros, {len(failures) - start} disagreements")


def fmt(value):
    return f"0x{value:X}" if isinstance(value, int) and value > 9 else str(value)


def same_name(doc, header):
    doc, header = norm(doc), norm(header)
    return doc == header or doc.endswith(header) or header.endswith(doc)


def check_header_field(stem, parts, words, disagree, chip):
    addr, shift, width = parts["_ADDR"], parts["_SHIFT"], parts["_WIDTH"]
    word = words.get(addr)
    if word is None:
        fail(f"header {stem}_ADDR 0x{addr:03X} is not a documented word")
        return
    if shift is None or width is None:
        fail(f"header {stem} lacks its shift or width")
        return
    name = re.sub(r"^IMB_(GLB_[A-Z]+|[A-Z]+_(CFG|STAT|COEF))_", "", stem)
    if shift + width > 32:
        count = (shift + width + 31) // 32
        doc = [words.get(addr + 4 * k) for k in range(count)]
        described = ", ".join(f"{w.name} [{w.fields[0].msb}:{w.fields[0].lsb}]" if w and w.fields else
                              (f"{w.name} [31:0]" if w else "none") for w in doc)
        fail(f"header {stem} is one field of {width} bits at 0x{addr:03X}; the document has {count} words "
             f"({described}, {word.source}); the header looks wrong")
        return
    fields = word.fields or [Field(31, 0, word.name, word.access)]
    match = [f for f in fields if f.lsb == shift and f.msb == shift + width - 1]
    named = [f for f in fields if f.name and same_name(f.name, name)]
    whole = not (len(fields) == 1 and fields[0].name == word.name and fields[0].mask != FULL)
    if not match and whole and shift == 0 and width == 32 and same_name(word.name, name):
        return
    if not match:
        doc = named[0] if named else None
        where = f"[{doc.msb}:{doc.lsb}]" if doc else "no field of that name"
        evidence = ""
        if (addr, "wmask") in chip:
            evidence = f", and the chip writes 0x{chip[(addr, 'wmask')]:08X}"
        fail(f"header {stem} gives bits [{shift + width - 1}:{shift}], the document {where} ({cite(word)}"
             f"{evidence}); the header looks wrong")
        if not doc:
            return
        parts = dict(parts, _MASK=None)
        match = [doc]
    field = match[0]
    if field.name and not named:
        fail(f"header {stem} names bits [{field.msb}:{field.lsb}] of {word.name}, which the document names "
             f"'{field.name}' ({cite(word)}); the header looks wrong")
    if parts["_MASK"] is not None and parts["_MASK"] != field.mask:
        disagree(f"{stem}_MASK", parts["_MASK"], field.mask, cite(word))
    if parts["_RESET"] is not None and word.reset is not None:
        doc = (word.reset & field.mask) >> field.lsb
        if parts["_RESET"] != doc:
            disagree(f"{stem}_RESET", parts["_RESET"], doc, cite(word))


# Compare the reset bank of the Tuning page


def check_tuning(banks):
    log("reset words of the Tuning page against the bank tables")
    lines = page_lines("tuning.rst")
    title = "Tuning, Reset values"
    names = {}
    for unit, page_words in banks.items():
        for word in page_words:
            names.setdefault(norm(word.name), []).append((unit, word))
    compared = 0
    for table_title, header, rows, line in list_tables(lines, "tuning.rst"):
        if header[:2] != ["Word", "Value"] or "Bank" not in header:
            continue
        bank_col = header.index("Bank")
        for row in rows:
            where = f"tuning.rst line {line}, {row[0]}"
            unit = re.match(r"(imb_\w+)", row[bank_col])
            if not unit:
                raise ParseError(f"{where}: no bank named")
            for word_name in re.findall(r"``(\w+)``", row[0]):
                found = [w for u, w in names.get(norm(word_name), []) if u == unit.group(1)]
                if len(found) != 1:
                    fail(f"{title}: {word_name} of {unit.group(1)} is not a word of its bank table")
                    continue
                word = found[0]
                if "Reset word" in header:
                    doc = number(row[header.index("Reset word")], where)
                    compared += 1
                    if doc != word.reset:
                        fail(f"{word.name}: {title} gives 0x{doc:05X}, {cite(word)} gives 0x{word.reset:05X}")
                    continue
                value = tuning_value(row[1], where)
                frac = int(re.fullmatch(r"Q-?\d+\.(\d+)", word.bank[3]).group(1)) if word.bank[3] != "count" else 0
                raw = word.reset
                if word.used != FULL and raw >> (word.used.bit_length() - 1) & 1:
                    raw -= 1 << word.used.bit_length()
                compared += 1
                if abs(raw - value * 2 ** frac) > 1:
                    fail(f"{word.name}: {title} gives {row[1]}, {cite(word)} gives 0x{word.reset:X} "
                         f"({raw / 2 ** frac:g})")
    if compared == 0:
        raise ParseError("tuning.rst: no reset table found")
    log(f"  {compared} words compared")


def tuning_value(text, where):
    match = re.match(r"(2\^(-?\d+)|-?\d+(\.\d+)?)", text.strip())
    if not match:
        raise ParseError(f"{where}: cannot read the value '{text}'")
    if match.group(2):
        return 2.0 ** int(match.group(2))
    return float(match.group(1))


def chip_facts(records, words):
    """Reset values and write masks as the chip shows them, for the verdict
    on a header difference."""
    facts = {}
    for record in records:
        if record[0] == "reset" and not record[4]:
            facts[(record[2], "reset")] = record[3]
    masks = {}
    for _, addr, old, old_err, pattern, strb, werr, new, new_err in (r for r in records if r[0] == "mask"):
        if strb != 0xF:
            continue
        if pattern == FULL and not werr:
            masks[addr] = new
        if pattern == 0 and addr in masks and not werr:
            word = words.get(addr)
            if word is not None and word.access in ("RW", "see bits"):
                facts[(addr, "wmask")] = masks[addr] & ~new & FULL
    return facts


def main():
    if len(sys.argv) != 2:
        print("usage: test.py BUILD_FOLDER")
        return 2
    build = Path(sys.argv[1])
    try:
        bases, words, banks, extra = build_map()
        log(f"{len(words)} documented words in {len(included_pages())} pages included by the Interface page")
        whole = [w.name for w in words.values() if not w.fields]
        log(f"  words without a bit range, taken as 32-bit values: {', '.join(whole)}")
        pwm_cfg0 = next(w for w in words.values() if w.name == "PWM_CFG0")
        half = [f for f in pwm_cfg0.fields if f.name == "T_HALF"][0]
        t_half = (pwm_cfg0.reset & half.mask) >> half.lsb
        dead = [f for f in pwm_cfg0.fields if f.name == "DEAD_TIME"][0]
        max_dead = dead.mask >> dead.lsb
        status_bit = [f for f in next(w for w in words.values() if w.name == "GLB_STATUS").fields
                      if f.name == "COMMIT_APPLIED"][0].lsb
        check_tuning(banks)
        records = read_log(build)
        chip = chip_facts(records, words)
        check_reset(records, words, extra, t_half, max_dead)
        check_masks(records, words, chip)
        check_unaligned(records, words)
        check_unmapped(records, words)
        check_commit(records, words, t_half, status_bit)
        check_header(words, bases, banks, chip)
    except (ParseError, StopIteration, IndexError, KeyError) as error:
        log(f"FAIL: cannot check: {error!r}")
        return 1
    if failures:
        log(f"FAIL: {len(failures)} mismatches")
        return 1
    log("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
