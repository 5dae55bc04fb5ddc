#!/usr/bin/env python3
"""Control datapath runs against the integer model"""
import re
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from imb_model.compare import ErrorBound, Mismatch, check_latency, compare_ticks  # noqa: E402
from imb_model.ctrl import CtrlModel  # noqa: E402
from imb_model.ticklog import LogError, read_log  # noqa: E402
from imb_model.tables import TableError  # noqa: E402

RUNS = 3
TICKS = 1500
LATENCY_MAX = 480

build = Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build" / "ctrl_random"
failures = 0
bound = ErrorBound()
started = time.time()

# build the model from the specifications
try:
    model = CtrlModel()
except (TableError, OSError) as error:
    print(f"model cannot be built: {error}")
    print("TEST FAILED")
    sys.exit(1)

for run in range(1, RUNS + 1):
    folder = build / f"run{run}"
    print(f"run {run}: reading {folder / 'tick.log'}")
    try:
        # report the simulation speed of the run
        speed = re.search(r"simulated (\d+) clocks in ([\d.]+) s wall, (\d+) clocks/s",
                          (folder / "sim.log").read_text())
        if speed:
            print(f"run {run}: {speed.group(1)} clocks in {speed.group(2)} s, "
                  f"{speed.group(3)} clocks/s")
        else:
            print(f"run {run}: no speed line in sim.log")
            failures += 1

        ticks = read_log(folder / "tick.log")
        if len(ticks) != TICKS:
            raise Mismatch(f"{len(ticks)} ticks logged, {TICKS} expected")
        worst = check_latency(ticks, LATENCY_MAX)
        print(f"run {run}: {len(ticks)} ticks, worst latency {worst} clocks")
        matched = compare_ticks(ticks, model, bound, progress=500)
        print(f"run {run}: {matched} ticks match the model")
    except (LogError, Mismatch, OSError, TableError, ValueError) as error:
        print(f"run {run}: {error}")
        failures += 1

# floating-point error of every compared register, reported only
print("float error bound per register (largest over the matched ticks):")
for line in bound.report(model):
    print(line)

print(f"wall time {time.time() - started:.1f} s")
if failures:
    print(f"TEST FAILED ({failures} runs)")
    sys.exit(1)
print("TEST PASSED")
