"""Schedule tables read from the unit specifications"""
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
DOC = ROOT / "doc"


class TableError(Exception):
    pass


def simple_tables(path):
    """Yield every reStructuredText simple table as (header cells, rows of cells)."""
    lines = Path(path).read_text().splitlines()
    index = 0
    while index < len(lines):
        if not re.fullmatch(r"=+( +=+)+ *", lines[index]):
            index += 1
            continue
        border = lines[index]
        spans = [(m.start(), m.end()) for m in re.finditer(r"=+", border)]
        body = []
        index += 1
        while index < len(lines) and lines[index].strip() != border.strip():
            body.append(lines[index])
            index += 1
        header = body
        index += 1
        rows = []
        while index < len(lines) and lines[index].strip() != border.strip():
            if lines[index].strip():
                rows.append(_cells(lines[index], spans))
            index += 1
        index += 1
        yield [_cells(h, spans) for h in header][0] if header else [], rows


def _cells(line, spans):
    cells = []
    for number, (start, end) in enumerate(spans):
        stop = spans[number + 1][0] if number + 1 < len(spans) else len(line)
        cells.append(line[start:stop].strip())
    return cells


def find_table(path, first_column, must_have):
    for header, rows in simple_tables(path):
        if header and header[0] == first_column and all(h in header for h in must_have):
            return header, rows
    raise TableError(f"{path}: no schedule table with columns {must_have}")


def _int(text, context):
    try:
        return int(text, 0)
    except ValueError:
        raise TableError(f"{context}: bad number {text!r}") from None


def _steps(text, context):
    match = re.fullmatch(r"(\d+)(?:\s*-\s*(\d+))?", text)
    if not match:
        raise TableError(f"{context}: bad step {text!r}")
    low = int(match.group(1))
    high = int(match.group(2) or low)
    return range(low, high + 1)


def _bubble():
    return {"mac": 0}


def cc_table(path=DOC / "cc.rst"):
    """The imb_cc schedule. Returns a list of step dicts."""
    return _cc_parse(path)[0]


def cc_names(path=DOC / "cc.rst"):
    """Register names taken from the Result column of the last step writing each one."""
    return _cc_parse(path)[1]


def cc_cut_table(path=DOC / "cc.rst"):
    """The imb_cc cut schedule, which runs from the apex."""
    return _cc_parse(path, "Cut step", r"cut table of (\d+)\s+steps")[0]


def cc_cut_names(path=DOC / "cc.rst"):
    return _cc_parse(path, "Cut step", r"cut table of (\d+)\s+steps")[1]


def cc_helper(path=DOC / "cc.rst"):
    """Helper operations of imb_cc as (operation, start step, operand register, denominator).

    The denominator is None for a divide by the root before it, and for the
    divide by a register the numerator is the constant given as N = 2^K.
    """
    header, rows = find_table(path, "Start step", ("Operation", "Operand"))
    col = {name: header.index(name) for name in header}
    ops = []
    for cells in rows:
        context = f"{path.name} helper step {cells[col['Start step']]}"
        operation = cells[col["Operation"]]
        if operation not in ("root", "divide"):
            raise TableError(f"{context}: bad operation {operation!r}")
        operand = cells[col["Operand"]]
        match = re.match(r"([RN]) = r(\d+)", operand)
        den = re.match(r"D = r(\d+), N = 2\^(\d+)", operand)
        if match:
            ops.append((operation, _int(cells[col["Start step"]], context), int(match.group(2)),
                        None))
        elif den and operation == "divide":
            ops.append((operation, _int(cells[col["Start step"]], context),
                        1 << int(den.group(2)), int(den.group(1))))
        else:
            raise TableError(f"{context}: bad operand {operand!r}")
    return ops


def cc_cut_steps(table, helper):
    """Steps of the imb_cc cut that the side logic keys on, found in the cut schedule.

    scale: the first read of the voltage quotient minus one (B_EXT 11),
    bound: the first read of the quotient (B_EXT 10) after the last root,
    export: the step that writes cut q (r46), anchor: the last step that
    writes anchor d (r42), lag_flag: four steps after the last read of the
    lag gain (B_EXT 12), once both lag products are written.
    """
    def reads(index):
        return [n for n, step in enumerate(table)
                if step.get("mac") and step.get("b_src") == "B_EXT" and step.get("b_idx") == index]

    def writes(register):
        return [n for n, step in enumerate(table)
                if step.get("wb") and step.get("wb_idx") == register]

    last_root = max(step for operation, step, _, _ in helper if operation == "root")
    if not reads(11) or not writes(46) or not writes(42) or not reads(12):
        raise TableError("cc cut schedule: no scale read, lag step, cut or anchor write")
    return {"scale": reads(11)[0], "bound": min(n for n in reads(10) if n > last_root),
            "export": writes(46)[-1], "anchor": writes(42)[-1], "lag_flag": reads(12)[-1] + 4}


def sync_table(path=DOC / "sync.rst"):
    """The imb_sync schedule, in the same table layout as imb_cc."""
    return _cc_parse(path)[0]


def sync_names(path=DOC / "sync.rst"):
    return _cc_parse(path)[1]


def outer_table(path=DOC / "outer.rst"):
    """The imb_outer schedule, in the same table layout as imb_cc."""
    return _cc_parse(path)[0]


def outer_names(path=DOC / "outer.rst"):
    return _cc_parse(path)[1]


def _cc_parse(path, first="Step", count=r"table of (\d+) steps"):
    header, rows = find_table(path, first, ("Op", "A", "B", "Shift", "Dest", "Clamp",
                                            "Predicate", "Flag"))
    col = {name: header.index(name) for name in header}
    table = {}
    names = {}
    for cells in rows:
        context = f"{path.name} step {cells[col[first]]}"
        numbers = _steps(cells[col[first]], context)
        op = cells[col["Op"]]
        for number in numbers:
            if number in table:
                raise TableError(f"{context}: step {number} twice")
            if op == "nop":
                table[number] = _bubble()
                continue
            if op not in ("start", "add"):
                raise TableError(f"{context}: bad op {op!r}")
            step = {"mac": 1, "start": int(op == "start")}
            step.update(_cc_a(cells[col["A"]], context))
            step.update(_cc_b(cells[col["B"]], context))
            shift = cells[col["Shift"]]
            if shift == "frame":
                step["shift_ext"] = 1
            else:
                step["shift"] = _int(shift, context)
            dest = cells[col["Dest"]]
            if dest != "-":
                step["wb"] = 1
                step["wb_idx"] = _reg(dest, context)
                if "Result" in col:
                    names[step["wb_idx"]] = cells[col["Result"]]
            clamp = cells[col["Clamp"]]
            if clamp != "-":
                step["lim"] = _int(clamp, context)
            predicate = cells[col["Predicate"]]
            if predicate != "-":
                match = re.fullmatch(r"([cf])(\d)\s*=\s*([01])", predicate)
                if not match:
                    raise TableError(f"{context}: bad predicate {predicate!r}")
                offset = 8 if match.group(1) == "c" else 0
                step.update(pred_en=1, pred_idx=offset + int(match.group(2)),
                            pred_pol=int(match.group(3)))
            flag = cells[col["Flag"]]
            if flag != "-":
                match = re.fullmatch(r"(sign|clamp)\s+f(\d)", flag)
                if not match:
                    raise TableError(f"{context}: bad flag {flag!r}")
                step["flag_mode"] = "FL_SIGN" if match.group(1) == "sign" else "FL_CLAMP"
                step["flag_idx"] = int(match.group(2))
            table[number] = step
    return _dense(table, path, count), names


def step_count(path, pattern):
    match = re.search(pattern, Path(path).read_text())
    if not match:
        raise TableError(f"{path}: no step count")
    return int(match.group(1))


def _dense(table, path, pattern=r"table of (\d+) steps"):
    count = step_count(path, pattern)
    missing = [n for n in range(count) if n not in table]
    if missing or max(table) >= count:
        raise TableError(f"{path}: {count} steps, rows missing {missing[:8]}, last {max(table)}")
    return [table[n] for n in range(count)]


def _reg(text, context):
    match = re.fullmatch(r"r(\d+)(?:\s+\w+)?", text)
    if not match or int(match.group(1)) > 63:
        raise TableError(f"{context}: bad register {text!r}")
    return int(match.group(1))


def _cc_a(text, context):
    if text == "one":
        return {"a_src": "A_ONE"}
    match = re.fullmatch(r"(ext|bank)\s+(\d+)", text)
    if match:
        return {"a_src": "A_EXT" if match.group(1) == "ext" else "A_COEF",
                "a_idx": int(match.group(2))}
    return {"a_src": "A_REG", "a_idx": _reg(text, context)}


def _cc_b(text, context):
    match = re.fullmatch(r"(ext|bank|imm)\s+(-?\d+)", text)
    if match:
        kind, value = match.group(1), int(match.group(2))
        if kind == "imm":
            return {"b_src": "B_IMM", "b_imm": value}
        return {"b_src": "B_EXT" if kind == "ext" else "B_COEF", "b_idx": value}
    if text.startswith("reg "):
        return {"b_src": "B_REG", "b_idx": _reg(text[4:], context)}
    raise TableError(f"{context}: bad B operand {text!r}")


# imb_mod names, as listed in doc/mod.rst and doc/regs_mod.rst
MOD_A_EXT = {"RAW_VP": 0, "RAW_VN": 1, "CORDIC_X": 2, "CORDIC_Y": 3, "CORDIC_Z": 4,
             "VREF_PD": 5, "VREF_PQ": 6, "VREF_ND": 7, "VREF_NQ": 8, "DAMP_ALPHA": 9,
             "DAMP_BETA": 10, "MAX": 11, "MIN": 12, "RAW_ICA": 13, "RAW_ICB": 14,
             "RAW_ICC": 15, "DAMP_BOUND": 16, "ANCHOR_D": 17, "ANCHOR_Q": 18, "RESULT": 19}
MOD_B_EXT = {"MANT": 0, "COS": 1, "SIN": 2, "SIN_NEG": 3, "T_HALF": 4, "SIGN_A": 5,
             "SIGN_B": 6, "SIGN_C": 7, "QUOT": 8, "QUOT_LESS_ONE": 9, "SIGN_NB": 10}
MOD_BANK = {"OFS_VP": 0, "GAIN_VP": 1, "OFS_VN": 2, "GAIN_VN": 3, "K_LIM": 4, "K_NP": 5}
MOD_LIMITS = {"POS": 1, "VEC": 2, "ZERO": 3, "CMP": 4, "UNIT": 5}
MOD_PREDICATES = {"BACKSTOP": (0, 1), "SENS_NEG": (1, 1), "SENS_POS": (1, 0),
                  "UPPER_A": (9, 0), "LOWER_A": (9, 1), "UPPER_B": (10, 0),
                  "LOWER_B": (10, 1), "UPPER_C": (11, 0), "LOWER_C": (11, 1)}
MOD_FLAGS = {"BACKSTOP": ("FL_CLAMP", 0), "SENS": ("FL_SIGN", 1), "ZERO": ("FL_CLAMP", 2),
             "SAT_A": ("FL_CLAMP", 3), "SAT_B": ("FL_CLAMP", 4), "SAT_C": ("FL_CLAMP", 5),
             "LIMIT": ("FL_CLAMP", 6), "SCALED": ("FL_CLAMP", 7)}


def mod_table(path=DOC / "mod.rst"):
    return _mod_parse(path)[0]


def mod_names(path=DOC / "mod.rst"):
    return _mod_parse(path)[1]


def _mod_parse(path):
    n_steps = step_count(path, r"schedule has (\d+) steps")
    header, rows = find_table(path, "Step", ("Acc", "A", "B", "Shift", "Destination",
                                             "Clamp", "Predicate", "Flag"))
    col = {name: header.index(name) for name in header}
    table = {}
    names = {}
    for cells in rows:
        context = f"{path.name} step {cells[col['Step']]}"
        number = _int(cells[col["Step"]], context)
        if number in table:
            raise TableError(f"{context}: step twice")
        step = {"mac": 1, "start": int(cells[col["Acc"]] == "start")}
        if cells[col["Acc"]] not in ("start", "add"):
            raise TableError(f"{context}: bad Acc {cells[col['Acc']]!r}")

        a = cells[col["A"]]
        if a.startswith("ext "):
            step.update(a_src="A_EXT", a_idx=_name(MOD_A_EXT, a[4:], context))
        elif a.startswith("bank "):
            step.update(a_src="A_COEF", a_idx=_name(MOD_BANK, a[5:], context))
        elif a == "one":
            step.update(a_src="A_ONE")
        else:
            step.update(a_src="A_REG", a_idx=_reg(a, context))

        b = cells[col["B"]]
        if b.startswith("ext "):
            step.update(b_src="B_EXT", b_idx=_name(MOD_B_EXT, b[4:], context))
        elif b.startswith("bank "):
            step.update(b_src="B_COEF", b_idx=_name(MOD_BANK, b[5:], context))
        elif b.startswith("reg "):
            step.update(b_src="B_REG", b_idx=_reg(b[4:], context))
        else:
            step.update(b_src="B_IMM", b_imm=_int(b, context))

        shift = cells[col["Shift"]]
        if shift == "frame":
            step["shift_ext"] = 1
        else:
            step["shift"] = _int(shift, context)
        dest = cells[col["Destination"]]
        if dest:
            step.update(wb=1, wb_idx=_reg(dest, context))
            names[step["wb_idx"]] = " ".join(dest.split()[1:])
        clamp = cells[col["Clamp"]]
        if clamp:
            step["lim"] = _name(MOD_LIMITS, clamp, context)
        predicate = cells[col["Predicate"]]
        if predicate:
            index, polarity = _name(MOD_PREDICATES, predicate, context)
            step.update(pred_en=1, pred_idx=index, pred_pol=polarity)
        flag = cells[col["Flag"]]
        if flag:
            mode, index = _name(MOD_FLAGS, flag, context)
            step.update(flag_mode=mode, flag_idx=index)
        table[number] = step
    if max(table) >= n_steps:
        raise TableError(f"{path}: step {max(table)} past {n_steps} steps")
    return [table.get(n, _bubble()) for n in range(n_steps)], names


def mod_helper(path=DOC / "mod.rst"):
    """Start clocks of the four helper operations of the limit, and the root and divide lengths."""
    text = " ".join(Path(path).read_text().split())
    starts = {}
    for name in ("ROOT_ANCHOR", "DIV_SCALE", "ROOT_SEG", "DIV_SEG"):
        match = re.search(rf"``{name}`` - F\+(\d+) - ", text)
        if not match:
            raise TableError(f"{path}: no row for the helper operation {name}")
        starts[name] = int(match.group(1))
    lengths = {}
    for kind in ("root", "divide"):
        match = re.search(rf"Each {kind} takes (\d+) clocks", text)
        if not match:
            raise TableError(f"{path}: no clock count of the helper {kind}")
        lengths[kind] = int(match.group(1))
    return starts, lengths


def mod_shadow_clock(path=DOC / "mod.rst"):
    """Clock after F of the shadow request."""
    text = " ".join(Path(path).read_text().split())
    match = re.search(r"shadow request is raised in clock F\+(\d+)", text)
    if not match:
        raise TableError(f"{path}: no clock of the shadow request")
    return int(match.group(1))


def _name(names, text, context):
    key = text.split()[0] if text else text
    if key not in names:
        raise TableError(f"{context}: unknown name {text!r}")
    return names[key]


def outer_timing(path=DOC / "outer.rst"):
    """Clocks from F of the supervisor evaluation and the four helper starts."""
    text = " ".join(Path(path).read_text().split())
    events = {"supervisor": r"F\+(\d+) \(read clock of step \d+\), called S",
              "ramp": r"F\+(\d+) \(read clock of step \d+\) - Helper starts the ramp",
              "scale": r"F\+(\d+) \(read clock of step \d+\) - Helper starts the scale",
              "i_neg_root": r"F\+(\d+) \(read clock of step \d+\) - Helper starts the root "
                            r"of the measured",
              "root": r"F\+(\d+) \(read clock of step \d+\) - Helper starts the square root"}
    clocks = {}
    for name, pattern in events.items():
        match = re.search(pattern, text)
        if not match:
            raise TableError(f"{path}: no clock for the {name} event")
        clocks[name] = int(match.group(1))
    return clocks


def helper_clocks(path=DOC / "outer.rst"):
    """Clock counts of the helper divide and root."""
    text = " ".join(Path(path).read_text().split())
    counts = {}
    for name in ("Divide", "Root"):
        match = re.search(name + r" - [^-]+ - .+? - (\d+) ", text)
        if not match:
            raise TableError(f"{path}: no clock count for the helper {name.lower()}")
        counts[name.lower()] = int(match.group(1))
    return counts


def outer_operands(path=DOC / "outer.rst"):
    """B_EXT 3 and 4 as (negated, fraction bits, register), and the divisor and root registers."""
    text = " ".join(Path(path).read_text().split())
    operands = {}
    for index in (3, 4):
        match = re.search(rf"``B_EXT`` - {index} - ``(-?)q(\d+)\(r(\d+)\)``", text)
        if not match:
            raise TableError(f"{path}: no rounded register operand for B_EXT {index}")
        operands[f"b{index}"] = (match.group(1) == "-", int(match.group(2)), int(match.group(3)))
    match = re.search(r"Divide - N = ``IMAX`` \(bank word 6\), D = r(\d+)", text)
    if not match:
        raise TableError(f"{path}: no divisor of the scale")
    operands["divisor"] = int(match.group(1))
    match = re.search(r"Root - R = r(\d+)", text)
    if not match:
        raise TableError(f"{path}: no operand of the root")
    operands["root"] = int(match.group(1))
    return operands
