#!/usr/bin/env python3
"""Control datapath runs against the integer model"""
import copy
import math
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
CUT_BOUND = 1e-3
CUT_EDGE = 2e-3
RANGE = 15.0
CROSS_EDGE = 1e-3
Z_MAX = 5.6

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
LIMITS = ("limit none", "limit segment", "limit scaled anchor",
          "limit VLIM+ zero", "limit radial backstop", "limit compare backstop")
CUTS = ("cut voltage limit", "cut current limit alone", "cut current limit won",
        "cut on host references", "cut on outer references")
CASES += LIMITS + CUTS


def limit_outcomes(model, out):
    """Outcomes of the vector limit of imb_mod in this tick, as its cover properties count them."""
    flags = [(out.flags["mod"] >> bit) & 1 for bit in range(8)]
    zero = out.regs["mod"][15] == 0
    cmp_sat = flags[3] or flags[4] or flags[5]
    vector = flags[0] or flags[6]
    return dict(zip(LIMITS, (not vector and not cmp_sat and not zero,
                             flags[6] and not flags[7] and not zero,
                             flags[6] and flags[7] and not zero, zero, flags[0], cmp_sat)))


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


def tick_refs(tick, model, out):
    """id+, iq+, id-, iq- that the tick used, as signed words.

    The model moves the outer copy at the apex that ends the tick, so the
    outer references are taken from the copy logged at F.
    """
    if model.cc.host_ref_r:
        return [to_signed(tick.banks["cc"][word], 32) for word in model.cc.HOST_REF_WORDS]
    return [to_signed(word, 32) for word in out.outer_exp[:4]]


def q_real(word):
    return to_signed(word, 32) / float(1 << 20)


def coef_real(word, fraction):
    return to_signed(word, 18) / float(1 << fraction)


class CutCheck:
    """The feasible-reference cut of imb_cc against the law in floating point.

    The cut runs at the apex on what the previous tick left: v+dq and |v-dq|
    of imb_sync, the filtered positive-sequence current (r37, r38), VLIM (r6
    of imb_mod) and its damping share, the link hold, the damping filter and
    the filter of |v-dq| (r44, r49, r50), the reference in use (r47, r48),
    the lag flag and the run state, with the banks and references of this
    tick. The voltage cut is s i* + (s - 1) Y v_s with Z = r_ss + r_g +
    j (x_dec + x_g) of the bank and Y = conj(Z) q / 256, where
    q = floor(2^-8 / |Z|^2 65536) is the admittance quotient of the unit.
    Its step is coarse at a large Z (q is 587 at twice the grid of SCR 3
    and 8 at 5.6 pu), so an error of one step, (1 - s) |Z| |v_s| / 256, is
    allowed on top of the bound of 1e-3 pu, which covers the rounding of the
    squares (13 fractional bits per factor) and of the other quotients (16
    fractional bits). The flags are
    compared only where every limit is more than 2e-3 pu from its decision.
    Ticks in which a vector of the cut reaches 15 pu, beyond which the Q5.27
    scratch format saturates, ticks whose impedance lies outside 1/16 to
    5.6 pu, where the admittance saturates, and ticks whose lag residual lies
    within 1e-3 pu of its threshold are counted and left out.
    """

    def __init__(self):
        self.worst = 0.0
        self.where = ""
        self.ticks = 0
        self.outside = 0
        self.flag_faults = []
        self.counts = dict.fromkeys(CUTS, 0)
        self.new_run()

    def new_run(self):
        self.before = None
        self.lag_before = 0

    def law(self, tick, model, out):
        before, sync, mod = self.before, self.sync_before, self.mod_before
        bank = tick.banks["cc"]
        refs = [value / float(1 << 20) for value in tick_refs(tick, model, out)]
        vlim = q_real(mod[6])
        share_d = self.damp_share_before / float(1 << 20)
        hold, damp, neg = q_real(before[44]), q_real(before[49]), q_real(before[50])
        neg += coef_real(bank[34], 17) * (q_real(sync[33]) - neg)
        if self.run_before:
            hold = min(vlim, max(hold + 2.0**-14, vlim - 2.0**-5))
            damp += coef_real(bank[33], 17) * (share_d - damp)
        else:
            hold, damp = vlim, 0.0
        limit = max(0.0, hold - neg - damp - q_real(bank[32]))
        z_g = complex(coef_real(bank[30], 14), coef_real(bank[31], 14))
        z = complex(coef_real(bank[29], 14), coef_real(bank[14], 14)) + z_g
        source = complex(q_real(sync[27]), q_real(sync[28])) \
            - z_g * complex(q_real(before[37]), q_real(before[38]))
        star = source + z * complex(refs[0], refs[1])
        magnitude = abs(star)
        target = complex(refs[0], refs[1])
        voltage = magnitude > limit
        allowance = CUT_BOUND
        if voltage:
            scale = limit / magnitude
            quotient = min(65536, math.floor(2.0**-8 / abs(z) ** 2 * 65536))
            admittance = z.conjugate() * quotient / 256
            target = scale * target + (scale - 1) * admittance * source
            allowance += (1 - scale) * abs(z) * abs(source) / 256
        lag_edge = float("inf")
        step_size = 0.0
        if self.run_before and (voltage or self.lag_before):
            used = complex(q_real(before[47]), q_real(before[48]))
            gain = max(coef_real(bank[35], 17), 2.0**-17)
            step = target - used
            rest = max(abs(step.real), abs(step.imag)) * (1 - gain)
            lag_edge = abs(rest - 2.0**-7)
            step_size = abs(step)
            if voltage or rest > 2.0**-7:
                target = used + gain * step
        current_limit = max(0.0, q_real(tick.banks["outer"][6]) - math.hypot(refs[2], refs[3]))
        size = abs(target)
        current = size > current_limit
        if current:
            target = target * current_limit / size
        edge = min(abs(magnitude - limit), abs(size - current_limit))
        in_range = (max(magnitude, size, abs(source), step_size, *map(abs, refs)) < RANGE
                    and 1 / 16 <= abs(z) <= Z_MAX and lag_edge > CROSS_EDGE)
        return (target.real - refs[0], target.imag - refs[1], voltage, current, edge, in_range,
                allowance)

    def keep(self, tick, model, out):
        self.before = out.regs["cc"]
        self.sync_before = out.regs["sync"]
        self.mod_before = out.regs["mod"]
        self.damp_share_before = int(getattr(model.mod, "damp_share", 0))
        self.run_before = tick.run
        self.lag_before = model.cc.lag

    def __call__(self, tick, model, out):
        if self.before is not None:
            cut_d, cut_q, voltage, current, edge, in_range, allowance = self.law(tick, model, out)
            seen = model.cc.cut_exports()
            if not in_range:
                self.outside += 1
                self.keep(tick, model, out)
                return
            error = max(abs(cut_d - seen[0] / float(1 << 20)), abs(cut_q - seen[1] / float(1 << 20)))
            self.ticks += 1
            if error / allowance > self.worst:
                self.worst = error / allowance
                self.where = (f"tick {tick.number}: {error:.2e} pu against {allowance:.2e} pu, "
                              f"law ({cut_d:.5f}, {cut_q:.5f})")
            if edge > CUT_EDGE and bool(seen[4]) != (voltage and current):
                self.flag_faults.append(f"tick {tick.number}: cut_ilim {seen[4]}, law "
                                        f"{int(voltage and current)}")
            counts = self.counts
            counts["cut voltage limit"] += int(voltage and edge > CUT_EDGE)
            counts["cut current limit alone"] += int(current and not voltage and edge > CUT_EDGE)
            counts["cut current limit won"] += int(bool(seen[4]))
            acted = bool(seen[2] or seen[3])
            if acted:
                counts["cut on host references" if model.cc.host_ref_r
                       else "cut on outer references"] += 1
        self.keep(tick, model, out)


def feasible_view(tick, model, out):
    """The tick and outputs as the PI sees them, with the references after the cut."""
    cut = model.cc.cut_exports()
    if not (cut[2] or cut[3]):
        return tick, out
    tick, out = copy.copy(tick), copy.copy(out)
    refs = tick_refs(tick, model, out)
    feasible = [(refs[0] + cut[0]) & 0xFFFFFFFF, (refs[1] + cut[1]) & 0xFFFFFFFF]
    if model.cc.host_ref_r:
        tick.banks = dict(tick.banks)
        tick.banks["cc"] = list(tick.banks["cc"])
        tick.banks["cc"][19], tick.banks["cc"][20] = feasible
    else:
        out.outer_exp = tuple(feasible) + tuple(out.outer_exp[2:])
    return tick, out


def cpu_seconds(text):
    match = re.search(r"cpu ([\d.]+) s", text)
    return float(match.group(1)) if match else None


build = Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build" / "ctrl_random"
failures = 0
bound = ErrorBound()
coverage = Coverage()
outer_check = OuterCheck()
cc_check = CcCheck()
cut_check = CutCheck()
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
        cut_check.new_run()

        def observe(tick, model, out):
            coverage(tick, model, out)
            outer_check(tick, model, out)
            cut_check(tick, model, out)
            view_tick, view_out = feasible_view(tick, model, out)
            cc_check(view_tick, model, view_out)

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

# the cut against the law in floating point
print(f"cut of imb_cc against the law over {cut_check.ticks} ticks (bound {CUT_BOUND:g} pu "
      f"and one step of the admittance quotient):")
print(f"  largest difference {cut_check.worst:.2f} of its bound ({cut_check.where}), "
      f"{cut_check.outside} ticks beyond {RANGE:g} pu, outside the impedance range or at the "
      "lag threshold left out")
if cut_check.ticks == 0 or cut_check.worst > 1.0:
    failures += 1
for fault in cut_check.flag_faults[:10]:
    print(f"  {fault}")
failures += len(cut_check.flag_faults)
for name, count in cut_check.counts.items():
    coverage.counts[name] = count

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
