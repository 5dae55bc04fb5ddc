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
from imb_model.engine import to_signed  # noqa: E402
from imb_model.current import CcCheck  # noqa: E402
from imb_model.outer import OuterCheck  # noqa: E402
from imb_model.ticklog import LogError, read_log  # noqa: E402
from imb_model.tables import TableError  # noqa: E402

RUNS = 3
TICKS = 1500
LATENCY_MAX = 480
CPU_LIMIT = 240.0
CC_FLOAT_BOUND = 2e-4

# supervisor transitions that the three runs must reach
TRANSITIONS = ("NORMAL>SAG", "NORMAL>TRIP", "SAG>NORMAL", "SAG>RECOVERY", "SAG>TRIP",
               "RECOVERY>NORMAL", "RECOVERY>SAG", "RECOVERY>TRIP", "TRIP>NORMAL")

# conditions that the matched ticks of the three runs must reach
UNBALANCE = 0.05 * (1 << 20)
SAG_LEVEL = 0.9 * (1 << 20)
PHASES = tuple(f"{kind} change in outer phase {phase}"
               for kind in ("configuration", "outer bank") for phase in range(4))
CASES = PHASES + ("outer ticks", "|V+| below 0.9 pu", "|V-| above 0.05 pu",
                  "unbalanced and limited", "limit applied",
                  "limit released with a reversed error", "host references",
                  "outer references")
LIMITS = ("limit none", "limit q cut", "limit reserve kept", "limit d cut at the end",
          "limit VLIM+ zero", "limit radial backstop", "limit compare backstop")
CASES += LIMITS


def limit_outcomes(model, out):
    """Outcomes of the vector limit of imb_mod in this tick, as its cover properties count them."""
    flags = [(out.flags["mod"] >> bit) & 1 for bit in range(8)]
    zero = out.regs["mod"][15] == 0
    reserve = model.mod.floor_source == "reserve"
    cmp_sat = flags[3] or flags[4] or flags[5]
    vector = flags[0] or flags[6] or flags[7]
    return dict(zip(LIMITS, (not vector and not cmp_sat and not zero,
                             flags[7] and not reserve and not zero, reserve and not zero,
                             flags[6] and not flags[7] and not reserve and not zero, zero,
                             flags[0], cmp_sat)))


class Coverage:
    """Frame and controller conditions seen in the matching ticks."""

    def __init__(self):
        self.counts = dict.fromkeys(CASES, 0)
        self.new_run()

    def new_run(self):
        self.limit_before = 0
        self.signs_before = None
        self.before = None

    def __call__(self, tick, model, out):
        counts = self.counts
        if self.before is not None:
            if tick.outer_cfg != self.before.outer_cfg:
                counts[f"configuration change in outer phase {tick.outer_phase}"] += 1
            if tick.banks["outer"] != self.before.banks["outer"]:
                counts[f"outer bank change in outer phase {tick.outer_phase}"] += 1
        self.before = tick
        if "outer" in out.regs:
            counts["outer ticks"] += 1
        sync = [to_signed(word, 32) for word in out.regs["sync"]]
        limited = model.mod.limit_cur
        if sync[32] < SAG_LEVEL:
            counts["|V+| below 0.9 pu"] += 1
        if sync[33] > UNBALANCE:
            counts["|V-| above 0.05 pu"] += 1
            if limited:
                counts["unbalanced and limited"] += 1
        if limited:
            counts["limit applied"] += 1
        for name, reached in limit_outcomes(model, out).items():
            counts[name] += int(bool(reached))
        counts["host references" if model.cc.host_ref_r else "outer references"] += 1

        # an axis whose error in this tick opposes its output of the tick
        # before, in the first tick after the limit
        signs = model.cc.error_output_signs()
        if self.limit_before and not limited and tick.run and self.signs_before is not None:
            errors = signs[0]
            outputs = self.signs_before[1]
            if any(error != output for error, output in zip(errors, outputs)):
                counts["limit released with a reversed error"] += 1
        self.limit_before = limited
        self.signs_before = signs


def cpu_seconds(text):
    match = re.search(r"cpu ([\d.]+) s", text)
    return float(match.group(1)) if match else None


build = Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build" / "ctrl_random"
failures = 0
bound = ErrorBound()
coverage = Coverage()
outer_check = OuterCheck()
cc_check = CcCheck()
transitions = {}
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
    run_started = time.process_time()
    sim_log = ""
    try:
        # report the simulation speed of the run
        sim_log = (folder / "sim.log").read_text()
        speed = re.search(r"simulated (\d+) clocks in ([\d.]+) s wall, (\d+) clocks/s", sim_log)
        if speed:
            print(f"run {run}: {speed.group(1)} clocks in {speed.group(2)} s, "
                  f"{speed.group(3)} clocks/s")
        else:
            print(f"run {run}: no speed line in sim.log")
            failures += 1

        # add up the supervisor transitions that the harness counted
        line = re.search(r"supervisor transitions:(.*)", sim_log)
        if line is None:
            print(f"run {run}: no supervisor transition line in sim.log")
            failures += 1
        else:
            print(f"run {run}: supervisor transitions{line.group(1)}")
            for name, count in re.findall(r"(\w+>\w+) (\d+)", line.group(1)):
                transitions[name] = transitions.get(name, 0) + int(count)

        ticks = read_log(folder / "tick.log")
        if len(ticks) != TICKS:
            raise Mismatch(f"{len(ticks)} ticks logged, {TICKS} expected")
        worst = check_latency(ticks, LATENCY_MAX)
        print(f"run {run}: {len(ticks)} ticks, worst latency {worst} clocks")
        coverage.new_run()
        outer_check.new_run()
        cc_check.new_run()

        def observe(tick, model, out):
            coverage(tick, model, out)
            outer_check(tick, model, out)
            cc_check(tick, model, out)

        matched = compare_ticks(ticks, model, bound, progress=500, observe=observe)
        print(f"run {run}: {matched} ticks match the model")
    except (LogError, Mismatch, OSError, TableError, ValueError) as error:
        print(f"run {run}: {error}")
        failures += 1

    # add the simulator and replay CPU time of the run
    simulator = cpu_seconds(sim_log)
    replay = time.process_time() - run_started
    if simulator is None:
        print(f"run {run}: no CPU time in sim.log")
        failures += 1
    else:
        total = simulator + replay
        print(f"run {run}: CPU time {simulator:.1f} s simulation, {replay:.1f} s replay, "
              f"{total:.1f} s in all (limit {CPU_LIMIT:.0f} s)")
        if total > CPU_LIMIT:
            print(f"run {run}: over the CPU time budget")
            failures += 1

# floating-point error of every compared register, reported only
print("float error bound per register (largest over the matched ticks):")
for line in bound.report(model):
    print(line)

# imb_cc against the real-number equations
print(f"imb_cc against the real-number model over {cc_check.ticks} ticks "
      f"(relative where above 1 pu, bound {CC_FLOAT_BOUND:g}):")
for group, name in CcCheck.GROUPS.items():
    print(f"  {name:20s} largest difference {cc_check.worst[group]:.2e} "
          f"({cc_check.where[group]})")
    if cc_check.worst[group] > CC_FLOAT_BOUND:
        failures += 1
if cc_check.ticks == 0:
    print("  no tick compared")
    failures += 1
for name, count in cc_check.events.items():
    print(f"  {name:40s} {count:5d}{'' if count else '  never seen'}")
    if not count:
        failures += 1

# outer references against the real-number equations, reported here and
# checked by model_outer
print(f"outer references against the real-number model over {outer_check.ticks} outer ticks "
      f"(checked by model_outer):")
for name, error in zip(OuterCheck.NAMES, outer_check.worst):
    print(f"  {name:12s} largest difference {error:.2e}")
print(f"  peak current |I+| + |I-| above IMAX with d >= 0.1 pu: at most "
      f"{outer_check.excess:.2e} pu")
print(f"  largest id+ difference in {outer_check.worst_case}")
for fault in outer_check.faults[:10]:
    print(f"  {fault}")

# every supervisor transition and frame condition over the three runs
print("supervisor transitions over the three runs:")
for name in TRANSITIONS:
    count = transitions.get(name, 0)
    print(f"  {name:16s} {count:5d}{'' if count else '  never seen'}")
    if not count:
        failures += 1
unexpected = {name: count for name, count in transitions.items()
              if count and name not in TRANSITIONS}
for name, count in unexpected.items():
    print(f"  {name:16s} {count:5d}  not a transition of the supervisor")
    failures += 1
print("conditions over the matched ticks:")
for name in CASES:
    count = coverage.counts[name]
    print(f"  {name:40s} {count:5d}{'' if count else '  never seen'}")
    if not count:
        failures += 1

print(f"wall time {time.time() - started:.1f} s")
if failures:
    print(f"TEST FAILED ({failures} checks)")
    sys.exit(1)
print("TEST PASSED")
