#!/usr/bin/env python3
"""Tick log comparison against logs with known faults"""
import math
import random
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from imb_model.compare import Mismatch, check_latency, compare_ticks  # noqa: E402
from imb_model.ctrl import CtrlModel, TickInputs  # noqa: E402
from imb_model.ticklog import LogError, format_tick, read_log  # noqa: E402

TICKS = 60
build = Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build" / "model_compare"
build.mkdir(parents=True, exist_ok=True)
failures = 0
started = time.time()


def frame(rng, tick):
    """Raw words of a 1 pu, 50 Hz grid at OSR 256 with some noise."""
    cube = 256 ** 3
    theta = 50.0 * 62.5e-6 * tick
    raw = [0] * 12
    for phase in range(3):
        angle = 2 * math.pi * (theta - phase / 3)
        raw[phase] = round(math.cos(angle) / 2 * cube)
        raw[3 + phase] = round(0.3 * math.cos(angle - 0.5) / 3 * cube + rng.randrange(-99, 99))
        raw[6 + phase] = raw[3 + phase] + rng.randrange(-999, 999)
    raw[9] = raw[10] = round(0.52 * cube)
    return [word & 0xFFFFFFFF for word in raw]


# write a log from the model itself
print(f"writing a {TICKS}-tick log from the model")
rng = random.Random(3)
model = CtrlModel()
banks = {"sync": [0, 0x8000, 0, 0x8000, 0, 0x8000, 0xF146, 0xB5EB, 0xE6666, 0x11999A, 0x5A82,
                  0x1999A, 0x141B3, 0x71C7, 0x16C1, 0x15555, 0x1999A, 40, 200],
         "cc": [0, 0xC000] * 6 + [0x4000, 0x100, 0x8F6, 0x2000, 0x8000, 0x180000, 0x200000,
                                  0x80000, 0, 0x4000, 0x100, 0, 0, 0x70F, 0x1F8F1, 0x2000],
         "mod": [0, 0x8000, 0, 0x8000, 0x1279A, 0x4000, 0x1999A],
         "outer": [0x200000, 0x1333, 0x738, 0, 0x8000, 0x100000, 0x100000, 0xE6666, 0x66666, 0,
                   0, 0x38000, 0x8000, 0, 0, 0]}
outer_cfg = [0x4, 0xE6666, 0xF3333, 8, 0x26666, 0x73333, 0, 0, 600, 4000, 0, 0]
lines = []
for tick in range(TICKS):
    inputs = TickInputs(raw=frame(rng, tick), norm=(20 << 27) | (1 << 25) | 256,
                        run=int(tick >= 5), outer_phase=(tick + 1) % 4, t_half=5000, banks=banks,
                        outer_cfg=outer_cfg)
    lines += format_tick(tick, inputs, model.run_tick(inputs), latency=261)
good = build / "model.log"
good.write_text("\n".join(lines) + "\n")


def run_case(name, text, expect):
    """Compare one log; expect is None for a pass or a text the failure must contain."""
    global failures
    path = build / f"{name}.log"
    path.write_text(text)
    try:
        ticks = read_log(path)
        check_latency(ticks)
        compare_ticks(ticks, CtrlModel())
        outcome = None
    except (LogError, Mismatch) as error:
        outcome = str(error)
    if expect is None and outcome is None:
        print(f"  {name}: passes")
    elif expect is not None and outcome is not None and expect in outcome:
        print(f"  {name}: fails as expected ({outcome.splitlines()[0]})")
    else:
        failures += 1
        print(f"  {name}: FAIL, expected {expect!r}, got {outcome!r}")


def edit(predicate, change):
    """Apply change to the first line that predicate selects."""
    out = list(lines)
    for index, line in enumerate(out):
        if predicate(index, line):
            out[index:index + 1] = change(line)
            break
    return "\n".join(out) + "\n"


def tick_line(tick, kind):
    marks = [i for i, line in enumerate(lines) if line.startswith("T ")]
    start = marks[tick]
    return lambda index, line: index > start and line.startswith(kind)


def flip(line, field):
    parts = line.split()
    parts[field] = f"{int(parts[field], 16) ^ 1:0{len(parts[field])}x}"
    return [" ".join(parts)]


print("comparing the log and its faulty copies")
run_case("clean", good.read_text(), None)
run_case("register", edit(tick_line(30, "R cc"), lambda line: flip(line, 2 + 17)),
         "tick 30")
run_case("flags", edit(tick_line(12, "R sync"), lambda line: flip(line, -1)), "sync flags")
run_case("shadow", edit(tick_line(40, "S "), lambda line: flip(line, 1)), "shadow cmp0")
run_case("sync_flags", edit(tick_line(20, "Y "), lambda line: flip(line, 1)), "sync flags")
run_case("no_shadow", edit(tick_line(10, "S "), lambda line: []), "no S record")
run_case("no_regs", edit(tick_line(10, "R mod"), lambda line: []), "no R record for mod")
run_case("outer_register", edit(tick_line(21, "R outer"), lambda line: flip(line, 2 + 1)),
         "outer r1")
run_case("no_outer_regs", edit(tick_line(21, "R outer"), lambda line: []),
         "no R record for outer")
run_case("stray_outer_regs", edit(tick_line(22, "R mod"),
                                  lambda line: [line, "R outer" + " 0" * 15]),
         "does not run")
run_case("references", edit(tick_line(30, "X "), lambda line: flip(line, 2)), "outer iq_p_ref")
run_case("supervisor", edit(tick_line(30, "E "), lambda line: flip(line, 2)),
         "supervisor state_ticks")
run_case("no_supervisor", edit(tick_line(30, "E "), lambda line: []), "no E record")
run_case("no_bank", edit(tick_line(10, "B cc"), lambda line: []), "no cc bank")
run_case("no_latency", edit(tick_line(10, "L "), lambda line: []), "no latency record")
run_case("late", edit(tick_line(10, "L "), lambda line: ["L 481"]), "limit 480")
run_case("garbage", edit(tick_line(10, "P "), lambda line: [line, "Q 1"]), "unknown record")
run_case("short", edit(tick_line(10, "F "), lambda line: [line[:-9]]), "F needs")
run_case("empty", "", "no ticks")

# Write a second log in which an armed envelope trips the supervisor and the
# trip state falls inside tick 16, before its evaluation clock. imb_outer
# latches the trip state at F, so the supervisor stays in TRIP in tick 16,
# returns to NORMAL in tick 20, and the K record changes nothing.
print("writing a log with a supervisor trip and a clear inside a tick")
model = CtrlModel()
armed = outer_cfg[:7] + [0x180000] + outer_cfg[8:11] + [1]
lines = []
for tick in range(24):
    tripped = int(9 <= tick < 16)
    changes = [(100, 0)] if tick == 16 else []
    inputs = TickInputs(raw=frame(rng, tick), norm=(20 << 27) | (1 << 25) | 256,
                        run=int(tick >= 5 and not tripped), outer_phase=(tick + 1) % 4,
                        t_half=5000, banks=banks, outer_cfg=armed if tick < 16 else outer_cfg,
                        tripped=tripped if tick != 16 else 1, tripped_changes=changes)
    lines += format_tick(tick, inputs, model.run_tick(inputs), latency=261)
states = [line.split()[1] for line in lines if line.startswith("E ")]
if states[8] != "3" or states[16] != "3" or states[20] != "0":
    failures += 1
    print(f"  FAIL supervisor states {' '.join(states)}, TRIP expected in ticks 8 and 16 and "
          f"NORMAL in tick 20")
run_case("trip_clean", "\n".join(lines) + "\n", None)
run_case("no_trip_change", edit(tick_line(16, "K "), lambda line: []), None)

print(f"wall time {time.time() - started:.1f} s")
if failures:
    print(f"TEST FAILED ({failures} cases)")
    sys.exit(1)
print("TEST PASSED")
