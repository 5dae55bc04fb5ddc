"""Tick log reader"""
from dataclasses import dataclass, field

N_CH = 12
UNITS = ("sync", "cc", "mod", "outer")
N_CFG = 12


class LogError(Exception):
    pass


@dataclass
class Tick:
    number: int
    run: int
    outer_phase: int
    line: int
    raw: list = None
    norm: int = None
    t_half: int = None
    banks: dict = field(default_factory=dict)
    regs: dict = field(default_factory=dict)
    flags: dict = field(default_factory=dict)
    shadow: tuple = None
    latency: int = None
    sync_flags: int = None
    tripped: int = 0
    outer_cfg: list = None
    apex_mode: int = None
    outer_exp: tuple = None
    supervisor: tuple = None
    tripped_changes: list = field(default_factory=list)


def _hex(text, line_number):
    try:
        return int(text, 16)
    except ValueError:
        raise LogError(f"line {line_number}: bad hex value {text!r}") from None


def _dec(text, line_number):
    try:
        return int(text, 10)
    except ValueError:
        raise LogError(f"line {line_number}: bad decimal value {text!r}") from None


def _once(tick, name, line_number):
    if getattr(tick, name) is not None:
        raise LogError(f"line {line_number}: second {name} record in tick {tick.number}")


def read_log(path):
    """Parse a tick log into a list of Tick. Any line that does not parse raises LogError."""
    ticks = []
    tick = None
    with open(path) as handle:
        for line_number, text in enumerate(handle, 1):
            fields = text.split()
            if not fields:
                continue
            kind, args = fields[0], fields[1:]

            if kind == "T":
                if len(args) not in (3, 4):
                    raise LogError(f"line {line_number}: T needs 3 or 4 fields")
                tick = Tick(_dec(args[0], line_number), _dec(args[1], line_number),
                            _dec(args[2], line_number), line_number)
                if len(args) == 4:
                    tick.tripped = _dec(args[3], line_number)
                ticks.append(tick)
                continue
            if tick is None:
                raise LogError(f"line {line_number}: {kind} record before the first T")

            if kind == "F":
                if len(args) != N_CH + 1:
                    raise LogError(f"line {line_number}: F needs {N_CH + 1} fields")
                _once(tick, "raw", line_number)
                tick.raw = [_hex(a, line_number) for a in args[:N_CH]]
                tick.norm = _hex(args[N_CH], line_number)
            elif kind == "P":
                if len(args) != 1:
                    raise LogError(f"line {line_number}: P needs 1 field")
                _once(tick, "t_half", line_number)
                tick.t_half = _hex(args[0], line_number)
            elif kind == "B":
                if len(args) < 2 or args[0] not in UNITS:
                    raise LogError(f"line {line_number}: bad B record")
                if args[0] in tick.banks:
                    raise LogError(f"line {line_number}: second {args[0]} bank in tick {tick.number}")
                tick.banks[args[0]] = [_hex(a, line_number) for a in args[1:]]
            elif kind == "R":
                if len(args) < 3 or args[0] not in UNITS:
                    raise LogError(f"line {line_number}: bad R record")
                if args[0] in tick.regs:
                    raise LogError(f"line {line_number}: second {args[0]} R in tick {tick.number}")
                tick.regs[args[0]] = [_hex(a, line_number) for a in args[1:-1]]
                tick.flags[args[0]] = _hex(args[-1], line_number)
            elif kind == "C":
                if len(args) != N_CFG:
                    raise LogError(f"line {line_number}: C needs {N_CFG} fields")
                _once(tick, "outer_cfg", line_number)
                tick.outer_cfg = [_hex(a, line_number) for a in args]
            elif kind == "A":
                if len(args) != 1:
                    raise LogError(f"line {line_number}: A needs 1 field")
                _once(tick, "apex_mode", line_number)
                tick.apex_mode = _hex(args[0], line_number)
            elif kind == "X":
                if len(args) != 5:
                    raise LogError(f"line {line_number}: X needs 5 fields")
                _once(tick, "outer_exp", line_number)
                tick.outer_exp = tuple(_hex(a, line_number) for a in args)
            elif kind == "K":
                if len(args) != 2:
                    raise LogError(f"line {line_number}: K needs 2 fields")
                change = (_dec(args[0], line_number), _dec(args[1], line_number))
                tick.tripped_changes.append(change)
            elif kind == "E":
                if len(args) != 4:
                    raise LogError(f"line {line_number}: E needs 4 fields")
                _once(tick, "supervisor", line_number)
                tick.supervisor = tuple(_dec(a, line_number) for a in args)
            elif kind == "S":
                if len(args) != 5:
                    raise LogError(f"line {line_number}: S needs 5 fields")
                _once(tick, "shadow", line_number)
                tick.shadow = tuple(_hex(a, line_number) for a in args)
            elif kind == "L":
                if len(args) != 1:
                    raise LogError(f"line {line_number}: L needs 1 field")
                _once(tick, "latency", line_number)
                tick.latency = _dec(args[0], line_number)
            elif kind == "Y":
                if len(args) != 1:
                    raise LogError(f"line {line_number}: Y needs 1 field")
                _once(tick, "sync_flags", line_number)
                tick.sync_flags = _hex(args[0], line_number)
            else:
                raise LogError(f"line {line_number}: unknown record {kind!r}")
    if not ticks:
        raise LogError(f"{path}: no ticks")
    return ticks


def format_tick(number, inputs, out, latency=None):
    """Log lines of one tick in the order a testbench writes them."""
    lines = [f"T {number} {inputs.run} {inputs.outer_phase} {inputs.tripped}",
             "F " + " ".join(f"{raw & 0xFFFFFFFF:08x}" for raw in inputs.raw) + f" {inputs.norm:08x}",
             f"P {inputs.t_half:04x}"]
    for unit in UNITS:
        lines.append(f"B {unit} " + " ".join(f"{word:08x}" for word in inputs.banks[unit]))
    lines.append("C " + " ".join(f"{word:08x}" for word in inputs.outer_cfg))
    if inputs.apex_mode is not None:
        lines.append(f"A {inputs.apex_mode:08x}")
    for clock, value in inputs.tripped_changes:
        lines.append(f"K {clock} {value}")
    if out.outer_exp is not None:
        lines.append("X " + " ".join(f"{word:08x}" for word in out.outer_exp[:4])
                     + f" {out.outer_exp[4]}")
    for unit in UNITS:
        if unit in out.regs:
            words = " ".join(f"{word:08x}" for word in out.regs[unit])
            lines.append(f"R {unit} {words} {out.flags[unit]:02x}")
    if out.sync_flags is not None:
        lines.append(f"Y {out.sync_flags:x}")
    if out.shadow is not None:
        cmp0, cmp1, cmp2, upper, cmp_sat = out.shadow
        lines.append(f"S {cmp0:04x} {cmp1:04x} {cmp2:04x} {upper:x} {cmp_sat:x}")
    if latency is not None:
        lines.append(f"L {latency}")
    if out.supervisor is not None:
        lines.append("E " + " ".join(str(value) for value in out.supervisor))
    return lines
