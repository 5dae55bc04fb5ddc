"""Tick log comparison against the integer model"""
import argparse
import sys
import time
from pathlib import Path

from .ctrl import CtrlModel, TickInputs, norm_fields
from .engine import to_signed
from .ticklog import UNITS, LogError, read_log

LATENCY_MAX = 480
Q_ONE = 1 << 20


class Mismatch(Exception):
    pass


def tick_inputs(tick):
    missing = [name for name in ("raw", "norm", "t_half", "outer_cfg")
               if getattr(tick, name) is None]
    missing += [f"{unit} bank" for unit in UNITS if unit not in tick.banks]
    if missing:
        raise LogError(f"tick {tick.number} (line {tick.line}): no {', '.join(missing)}")
    return TickInputs(raw=tick.raw, norm=tick.norm, run=tick.run, outer_phase=tick.outer_phase,
                      t_half=tick.t_half, banks=tick.banks, tripped=tick.tripped,
                      outer_cfg=tick.outer_cfg, tripped_changes=tick.tripped_changes,
                      apex_mode=tick.apex_mode)


def check_latency(ticks, limit=LATENCY_MAX):
    """Every tick but a trailing one needs an L record at or under the limit."""
    worst = 0
    for index, tick in enumerate(ticks):
        if tick.latency is None:
            if index == len(ticks) - 1:
                continue
            raise Mismatch(f"tick {tick.number}: no latency record")
        worst = max(worst, tick.latency)
        if tick.latency > limit:
            raise Mismatch(f"tick {tick.number}: latency {tick.latency} clocks, limit {limit}")
    return worst


class ErrorBound:
    """Largest difference between the integer model and its exact twin, per register.

    A tick counts only when its raw words lie inside the modulator range and
    no raw word outside it came in the ticks before, the twin took the same
    branches (flags, wrap and voltage conditions), and no exact value left
    the 32-bit range, because a saturation or another branch is a difference
    of behaviour and not of arithmetic.
    """

    # ticks that the filters of imb_sync and imb_cc need to forget a bad frame
    SETTLE_TICKS = 300

    def __init__(self):
        self.worst = {}
        self.used = 0
        self.skipped = 0
        self.settling = 0

    def usable(self, inputs, out, exact_out, model, exact):
        _, _, osr = norm_fields(inputs.norm)
        full = osr ** 3
        if any(abs(to_signed(raw, 26)) > full for raw in inputs.raw):
            self.settling = self.SETTLE_TICKS
            return False
        if self.settling:
            self.settling -= 1
            return False
        if out.flags != exact_out.flags or out.sync_flags != exact_out.sync_flags:
            return False
        if (model.sync.cond_r, model.sync.cond4) != (exact.sync.cond_r, exact.sync.cond4):
            return False
        if out.shadow[3] != exact_out.shadow[3]:
            return False
        return all(-(1 << 31) <= value < (1 << 31)
                   for regs in exact_out.regs.values() for value in regs)

    def add_tick(self, inputs, out, exact_out, model, exact):
        if not self.usable(inputs, out, exact_out, model, exact):
            self.skipped += 1
            return
        self.used += 1
        for unit in out.regs:
            for index, name in model.reg_names(unit).items():
                error = abs(exact_out.regs[unit][index] - to_signed(out.regs[unit][index], 32))
                if error > self.worst.get((unit, index), (-1.0, name))[0]:
                    self.worst[(unit, index)] = (error, name)

    def report(self, model):
        lines = [f"  {self.used} ticks used, {self.skipped} left out (saturation, other branch, "
                 f"or a raw word outside the modulator range in the last {self.SETTLE_TICKS} "
                 f"ticks)"]
        for (unit, index), (error, name) in sorted(self.worst.items()):
            lines.append(f"  {unit:4s} r{index:<2d} {name:36s} {error:10.1f} LSB")
        return lines


def compare_ticks(ticks, model=None, bound=None, progress=None, observe=None):
    """Replay the logged inputs and return the number of ticks that matched.

    observe(tick, model, out) runs after every matching tick, for coverage and
    the real-number checks.
    """
    model = model or CtrlModel()
    exact = model.exact_twin() if bound is not None else None
    model.reset()
    if bound is not None:
        bound.settling = 0

    for count, tick in enumerate(ticks):
        last = count == len(ticks) - 1
        inputs = tick_inputs(tick)
        if exact is not None:
            exact.load_state(model)
            exact_out = exact.run_tick(inputs)
        out = model.run_tick(inputs)
        problems = []

        for unit in model.units:
            if unit not in out.regs:
                if unit in tick.regs:
                    problems.append(f"{unit} registers logged in a tick in which the unit "
                                    f"does not run")
                continue
            if unit not in tick.regs and last and unit == "outer":
                continue
            if unit not in tick.regs:
                raise Mismatch(f"tick {tick.number}: no R record for {unit}")
            seen = tick.regs[unit]
            expected = out.regs[unit]
            if len(seen) != len(expected):
                raise Mismatch(f"tick {tick.number}: {len(seen)} {unit} registers logged, "
                               f"{len(expected)} in the model")
            for index in range(len(expected)):
                if seen[index] != expected[index]:
                    problems.append(f"{unit} r{index} ({model.reg_name(unit, index)}): "
                                    f"expected {expected[index]:08x} seen {seen[index]:08x}")
            if tick.flags[unit] != out.flags[unit]:
                problems.append(f"{unit} flags: expected {out.flags[unit]:02x} "
                                f"seen {tick.flags[unit]:02x}")

        if model.has_shadow:
            if tick.shadow is None:
                raise Mismatch(f"tick {tick.number}: no S record")
            if tuple(tick.shadow) != tuple(out.shadow):
                names = ("cmp0", "cmp1", "cmp2", "upper", "cmp_sat")
                for name, seen, expected in zip(names, tick.shadow, out.shadow):
                    if seen != expected:
                        problems.append(f"shadow {name}: expected {expected:x} seen {seen:x}")
        if tick.sync_flags is not None and out.sync_flags is not None \
                and tick.sync_flags != out.sync_flags:
            problems.append(f"sync flags: expected {out.sync_flags:x} seen {tick.sync_flags:x}")

        # outer references read in this tick and the supervisor at its end
        if out.outer_exp is not None:
            if tick.outer_exp is None:
                raise Mismatch(f"tick {tick.number}: no X record")
            names = ("id_p_ref", "iq_p_ref", "id_n_ref", "iq_n_ref", "ref_cur_valid")
            for name, seen, expected in zip(names, tick.outer_exp, out.outer_exp):
                if seen != expected:
                    problems.append(f"outer {name}: expected {expected:x} seen {seen:x}")
        if out.supervisor is not None:
            if tick.supervisor is None and not last:
                raise Mismatch(f"tick {tick.number}: no E record")
            names = ("state", "state_ticks", "trip events", "change events")
            for name, seen, expected in zip(names, tick.supervisor or (), out.supervisor):
                if seen != expected:
                    problems.append(f"supervisor {name}: expected {expected} seen {seen}")

        if exact is not None and not problems:
            bound.add_tick(inputs, out, exact_out, model, exact)

        if problems:
            detail = "\n  ".join(problems[:12])
            more = f"\n  ... {len(problems) - 12} more" if len(problems) > 12 else ""
            raise Mismatch(f"first mismatch in tick {tick.number} (log line {tick.line}):\n"
                           f"  {detail}{more}{dense_note(ticks[:count + 1], model)}")
        if observe is not None:
            observe(tick, model, out)
        if progress and count % progress == 0:
            print(f"  tick {tick.number} matches")
    return len(ticks)


def dense_note(ticks, model):
    """Replay the ticks again clock by clock, and say so when that replay matches them."""
    if getattr(model, "dense", True):
        return ""
    print(f"  replaying {len(ticks)} ticks clock by clock")
    try:
        compare_ticks(ticks, type(model)(dense=True))
    except (Mismatch, LogError):
        return ""
    return ("\n  The clock-by-clock replay (IMB_MODEL_DENSE=1) matches these ticks, so a side acts "
            "in a clock that tickplan.side_clocks leaves out.")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Replay tick logs through the integer model")
    parser.add_argument("logs", nargs="+", type=Path)
    parser.add_argument("--bound", action="store_true", help="report the float error bound")
    args = parser.parse_args(argv)

    # build the model once, because compare_ticks resets it for every log
    status = 0
    model = CtrlModel()
    for path in args.logs:
        started = time.time()
        print(f"{path}: reading")
        try:
            ticks = read_log(path)
            worst = check_latency(ticks)
            bound = ErrorBound() if args.bound else None
            matched = compare_ticks(ticks, model, bound, progress=500)
            print(f"{path}: {matched} ticks match, worst latency {worst} clocks, "
                  f"{time.time() - started:.1f} s")
            if bound is not None:
                print("float error bound per register:")
                print("\n".join(bound.report(model)))
        except (LogError, Mismatch, OSError) as error:
            print(f"{path}: {error}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
