"""Tick log reader"""
from dataclasses import dataclass, field

N_CH = 12
N_REGS = 64
UNITS = ("sync", "cc", "mod")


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
                if len(args) != 3:
                    raise LogError(f"line {line_number}: T needs 3 fields")
                tick = Tick(_dec(args[0], line_number), _dec(args[1], line_number),
                            _dec(args[2], line_number), line_number)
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
                if len(args) != N_REGS + 2 or args[0] not in UNITS:
                    raise LogError(f"line {line_number}: bad R record")
                if args[0] in tick.regs:
                    raise LogError(f"line {line_number}: second {args[0]} R in tick {tick.number}")
                tick.regs[args[0]] = [_hex(a, line_number) for a in args[1:N_REGS + 1]]
                tick.flags[args[0]] = _hex(args[N_REGS + 1], line_number)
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
    lines = [f"T {number} {inputs.run} {inputs.outer_phase}",
             "F " + " ".join(f"{raw & 0xFFFFFFFF:08x}" for raw in inputs.raw) + f" {inputs.norm:08x}",
             f"P {inputs.t_half:04x}"]
    for unit in UNITS:
        lines.append(f"B {unit} " + " ".join(f"{word:08x}" for word in inputs.banks[unit]))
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
    return lines
