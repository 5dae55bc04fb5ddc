"""Constants read from the shared packages"""
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SCHED_PKG = ROOT / "rtl" / "pkg" / "imb_sched_pkg.sv"

OWNERS = {"OWN_NONE": 0, "OWN_SYNC": 1, "OWN_MOD": 2}
MODES = {"CORDIC_ROT": 0, "CORDIC_VEC": 1, "CORDIC_LIN": 2}


class PackageError(Exception):
    pass


def _number(text):
    text = text.replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'s?([dhb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"d": 10, "h": 16, "b": 2}[match.group(1)])
    return int(text)


def cordic_latency(path=SCHED_PKG):
    match = re.search(r"CORDIC_LAT\s*=\s*([^;]+);", Path(path).read_text())
    if not match:
        raise PackageError("CORDIC_LAT not found")
    return _number(match.group(1).strip())


def cordic_slots(path=SCHED_PKG):
    """CORDIC_SLOTS rows as (offset, owner, mode)."""
    text = Path(path).read_text()
    block = re.search(r"CORDIC_SLOTS\s*\[[^\]]*\]\s*=\s*'\{(.*?)\};", text, re.S)
    if not block:
        raise PackageError("CORDIC_SLOTS not found")
    rows = re.findall(r"'\{\s*offset:\s*([^,]+),\s*owner:\s*(\w+),\s*mode:\s*(\w+)\s*\}",
                      block.group(1))
    if not rows:
        raise PackageError("CORDIC_SLOTS has no rows")
    return tuple((_number(o.strip()), OWNERS[w], MODES[m]) for o, w, m in rows)


def _localparams(text):
    """Integer localparams of a package text, evaluated in order."""
    values = {}
    for name, expr in re.findall(r"localparam\s+int(?:\s+unsigned)?\s+(\w+)\s*=\s*([^;]+);", text):
        expr = re.sub(r"(?:\d+)?'s?[dhb][0-9a-fA-F_]+", lambda m: str(_number(m.group(0))), expr)
        expr = re.sub(r"\b([A-Z_][A-Z0-9_]*)\b", lambda m: str(values.get(m.group(1), m.group(1))),
                      expr)
        if re.fullmatch(r"[\d\s+\-*()]+", expr):
            values[name] = eval(expr)  # only digits and + - * ( ) remain
    return values


def _schedule_values(path=SCHED_PKG):
    """Integer localparams of the schedule package and its includes."""
    folder = Path(path).parent
    text = Path(path).read_text()
    for include in re.findall(r'`include\s+"([^"]+)"', text):
        text += "\n" + (folder / include).read_text()
    return _localparams(text)


def schedule_constant(name, path=SCHED_PKG):
    """One integer localparam of the schedule package."""
    values = _schedule_values(path)
    if name not in values:
        raise PackageError(f"{name} not found")
    return values[name]


def register_counts(path=SCHED_PKG):
    """Register file size of every engine unit, from the *_N_REGS localparams."""
    values = _schedule_values(path)
    counts = {}
    for unit in ("sync", "cc", "mod", "outer"):
        name = f"{unit.upper()}_N_REGS"
        if name in values:
            counts[unit] = values[name]
    return counts
