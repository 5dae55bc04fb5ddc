#!/usr/bin/env python3
"""Current of the rule for the feasible-reference cases"""
import argparse
import cmath
import math

import numpy

# Values are typed in from the documents, cited by title and section, so
# that the result does not depend on the models or on the judging code.

# plant defaults (Top-level testbench, Plant), per unit
L1, R1, CF, L2, R2 = 0.10, 0.005, 0.05, 0.04, 0.005
X_OVER_R = 10.0
V_BASE = 690.0 * math.sqrt(2.0 / 3.0)

# reset words (imb_cc coefficient bank, imb_mod coefficient bank, Outer-loop registers)
X_DEC = 0x08F6 / 2 ** 14
R_SS = 0x0052 / 2 ** 14
V_MARGIN = 0x3958 / 2 ** 20
K_CUT_LAG = 0x0800 / 2 ** 17
K_LIM = 0x1279A / 2 ** 17
IMAX = 1.0

# link halves in series (Top-level testbench, Plant)
C_LINK = 10.0e-3 / 2.0
S_BASE = 1.0e6

# tick and fundamental (Interface, and the plant bases)
TICK_S = 62.5e-6
OMEGA = 2.0 * math.pi * 50.0


def grid_impedance(scr):
    """Thevenin grid of the plant at X/R 10 (Top-level testbench, Plant)"""
    if scr <= 0.0:
        return 0j
    r = (1.0 / scr) / math.sqrt(1.0 + X_OVER_R ** 2)
    return complex(r, X_OVER_R * r)


def z_g_words(scr, scale):
    """Z_g as a case writes it, rounded to Q3.14 (Top-level testbench, Grid impedance)"""
    z = scale * grid_impedance(scr)
    return complex(round(z.real * 2 ** 14), round(z.imag * 2 ** 14)) / 2 ** 14


def vlim_of(link):
    """Linear range of the whole link (Modulator, Vector limit)"""
    return K_LIM * link / V_BASE


def rule(v, i_now, i_ref, vlim_cut, z_g):
    """Target of the rule in the frame of the filter voltage v, a real
    magnitude (Current control, Feasible reference, steps 4 to 10 without the
    lag of step 8)"""
    z = complex(R_SS, X_DEC) + z_g
    v_s = v - z_g * i_now
    v_star = v_s + z * i_ref
    target, cut = i_ref, abs(v_star) > vlim_cut
    if cut:
        target = (v_star * vlim_cut / abs(v_star) - v_s) / z
    if abs(target) > IMAX:
        target *= IMAX / abs(target)
    return target, cut


class Case:
    def __init__(self, name, scr, grid, link, i_ref, scale, damping=0.0):
        self.name, self.scr, self.grid, self.link, self.i_ref = name, scr, grid, link, i_ref
        self.z_grid = grid_impedance(scr)
        self.z_line = complex(R2, L2) + self.z_grid
        self.z_g = z_g_words(scr, scale)
        self.vlim = vlim_of(link)
        self.damping = damping
        self.vlim_cut = max(0.0, self.vlim - damping - V_MARGIN)

    def filter_voltage(self, i_src):
        return self.grid + self.z_line * i_src

    def to_source(self, i_local):
        """Grid current in the source frame from the frame of its filter voltage"""
        i_src = i_local
        for _ in range(50):
            vc = self.filter_voltage(i_src)
            i_src = i_local * vc / abs(vc)
        return i_src

    def mapped(self, i_src):
        """Rule applied to a grid current in the source frame, back in that frame"""
        vc = self.filter_voltage(i_src)
        turn = vc / abs(vc)
        target, cut = rule(abs(vc), i_src / turn, self.i_ref, self.vlim_cut, self.z_g)
        return target * turn, cut, turn

    def fixed_point(self):
        """Newton on the two real parts of i = rule(i), numerical Jacobian,
        started from one pass of the rule"""
        i = self.mapped(self.to_source(self.i_ref))[0]
        for count in range(1, 60):
            residual = self.mapped(i)[0] - i
            if abs(residual) < 1e-13:
                break
            jacobian = numpy.empty((2, 2))
            for column, delta in enumerate((1e-7, 1e-7j)):
                moved = (self.mapped(i + delta)[0] - (i + delta) - residual) / abs(delta)
                jacobian[:, column] = moved.real, moved.imag
            step = numpy.linalg.solve(jacobian, [-residual.real, -residual.imag])
            i += complex(step[0], step[1])
        else:
            raise RuntimeError(f"{self.name}: no fixed point, residual {abs(residual):.2e}")
        target, cut, turn = self.mapped(i)
        return i, turn, cut, count, abs(target - i)

    def converter_voltage(self, i_src):
        """Converter voltage that the plant needs for a grid current"""
        vc = self.filter_voltage(i_src)
        return vc + complex(R1, L1) * (i_src + 1j * CF * vc)

    def plant_at(self, v_conv):
        """Grid current of the plant driven by a converter voltage, source frame"""
        z1 = complex(R1, L1)
        vc = (v_conv / z1 + self.grid / self.z_line) / (1.0 / z1 + 1j * CF + 1.0 / self.z_line)
        return (vc - self.grid) / self.z_line

    def nearest_physical(self):
        """Grid current nearest to the reference whose converter voltage fits VLIM"""
        z1 = complex(R1, L1)
        offset = self.grid * (1.0 + 1j * CF * z1)
        gain = self.z_line + z1 + 1j * CF * z1 * self.z_line
        centre, radius = -offset / gain, self.vlim / abs(gain)
        turn = self.filter_voltage(self.i_ref) / abs(self.filter_voltage(self.i_ref))
        want = self.i_ref * turn
        for _ in range(50):
            away = want - centre
            best = want if abs(away) <= radius else centre + away * radius / abs(away)
            vc = self.filter_voltage(best)
            turn = vc / abs(vc)
            want = self.i_ref * turn
        return best / turn


def report(case, damping_note=""):
    print(f"\n{case.name}: SCR {case.scr:g}, grid {case.grid:g} pu, link {case.link:.1f} V, "
          f"reference {case.i_ref.real:+.3f} {case.i_ref.imag:+.3f}j pu, Z_g {case.z_g.real:.6f} "
          f"{case.z_g.imag:+.6f}j pu{damping_note}")
    print(f"  VLIM {case.vlim:.4f} pu, VLIM' {case.vlim_cut:.4f} pu")

    # one pass with the grid current at the reference, then the fixed point
    start = case.to_source(case.i_ref)
    once = case.mapped(start)[0] / case.mapped(start)[2]
    i_src, turn, cut, count, left = case.fixed_point()
    i_rule = i_src / turn
    vc = case.filter_voltage(i_src)
    print(f"  one pass: {once.real:.4f} {once.imag:+.4f}j pu")
    print(f"  fixed point: {i_rule.real:.4f} {i_rule.imag:+.4f}j pu (|i| {abs(i_rule):.4f}), cut {cut}, "
          f"{count} Newton steps, residual {left:.1e}, |vc| {abs(vc):.4f} pu, "
          f"vc at {math.degrees(cmath.phase(vc)):.2f} deg")

    # what the plant needs for it, and where it goes at the voltage of the rule
    v_need = case.converter_voltage(i_src)
    v_s = abs(vc) - case.z_g * i_rule
    v_rule = (v_s + (complex(R_SS, X_DEC) + case.z_g) * i_rule) * turn
    at_rule = case.plant_at(v_rule) / turn
    print(f"  plant: converter voltage {abs(v_need):.4f} pu for that current (VLIM {case.vlim:.4f}), "
          f"voltage of the rule {abs(v_rule):.4f} pu")
    print(f"  plant driven at the voltage of the rule: {at_rule.real:.4f} {at_rule.imag:+.4f}j pu, "
          f"{abs(at_rule - i_rule):.4f} pu from the rule")
    physical = case.nearest_physical()
    print(f"  nearest current to the reference within VLIM: {physical.real:.4f} {physical.imag:+.4f}j pu, "
          f"{abs(physical - case.i_ref):.4f} pu from the reference, rule {abs(i_rule - case.i_ref):.4f} pu")
    return i_rule, i_src


def lag_run(case, plan, start, lagging=False):
    """Reference in use of every tick under the lag, with the grid current
    taken to follow it at once. plan holds the link and the reference of each
    tick (Current control, Feasible reference, step 8)."""
    use, trace = start, []
    for link, reference in plan:
        case.i_ref = reference
        case.vlim_cut = max(0.0, vlim_of(link) - case.damping - V_MARGIN)
        target, cut, turn = case.mapped(case.to_source(use))
        target /= turn
        if cut or lagging:
            lagging = cut or max(abs(target.real - use.real), abs(target.imag - use.imag)) > 2 ** -7
            use = use + K_CUT_LAG * (target - use) if lagging else target
        else:
            use = target
        trace.append(use)
    return trace, lagging


def settled_from(trace, final, tolerance):
    """First tick from which the trace stays within tolerance of final"""
    first = None
    for tick, use in enumerate(trace):
        if abs(use - final) > tolerance:
            first = None
        elif first is None:
            first = tick
    return first


def physical_reach(case, start, target, tolerance, ticks=120):
    """First tick at which the grid current can be within tolerance of target
    (frame of the filter voltage), through the whole inductance with the
    capacitor left out and |v| <= VLIM. The time-optimal voltage has the full
    length and a fixed angle in the stationary frame, so every angle is tried."""
    x_total = L1 + L2 + case.z_grid.imag
    z_total = complex(R1 + R2 + case.z_grid.real, x_total)
    per_tick = 40
    step = TICK_S / per_tick
    angles = numpy.exp(1j * numpy.linspace(0.0, 2.0 * math.pi, 1440, endpoint=False))
    current = numpy.full(angles.shape, start)
    for n in range(ticks * per_tick):
        voltage = case.vlim * angles * cmath.exp(-1j * OMEGA * n * step)
        current = current + OMEGA / x_total * (voltage - case.grid - z_total * current) * step
        vc = case.grid + case.z_line * current
        distance = numpy.abs(current * numpy.abs(vc) / vc - target)
        if distance.min() <= tolerance:
            return (n + 1) / per_tick
    return None


def export_in_sag(phase_a, power, damping):
    """Export in a sag of phase a under the outer loop, Z_g 0: the link at
    which the uncut export just fits, and the 100 Hz ripple of the link"""
    positive, negative = (phase_a + 2.0) / 3.0, (1.0 - phase_a) / 3.0
    case = Case("", 6.0, positive, 1042.0, power + 0j, 0.0, negative + damping)
    current = power + 0j
    for _ in range(200):
        vc = abs(case.filter_voltage(case.to_source(current)))
        # reactive curve of the reset words (Outer-loop registers)
        current = complex(power / vc, -2.0 * max(0.0, 0.9 - vc))
    v_star = abs(vc + complex(R_SS, X_DEC) * current)
    link = (v_star + negative + damping + V_MARGIN) * V_BASE / K_LIM
    print(f"  in the sag: V+ {positive:.4f}, V- {negative:.4f} pu at the source, |vc| {vc:.4f} pu, "
          f"references {current.real:.4f} {current.imag:+.4f}j pu, |v*| {v_star:.4f} pu")
    print(f"  the rule cuts that export below a link of {link:.1f} V (VLIM' less |v-dq| and the damping share)")

    # ripple of the negative-sequence power on the whole link
    ripple = negative * abs(current) * S_BASE / link / (4.0 * math.pi * 50.0 * C_LINK)
    swing = 2.0 * K_LIM * ripple / V_BASE
    print(f"  100 Hz ripple of the link {ripple:.1f} V ({100.0 * ripple / link:.2f} %), VLIM {swing:.4f} pu peak to "
          f"peak against the band of the link hold of {2 ** -5:.4f} pu")

    # The hold falls to each trough and climbs back to 2^-5 below the crest,
    # so a ripple wider than that band reaches VLIM' and toggles the cut.
    reach = max(0.0, swing - 2 ** -5)
    print(f"  VLIM' swings by {reach:.4f} pu, so a cut in every tick needs references about "
          f"{reach / abs(complex(R_SS, X_DEC)):.3f} pu beyond the export, where IMAX leaves "
          f"{IMAX - abs(current):.3f} pu")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--damping", type=float, default=0.0,
                        help="damping share of VLIM' in pu (0 in a steady balanced state)")
    args = parser.parse_args()
    d = args.damping
    note = f", damping share {d:g} pu" if d else ""
    hold_ref = complex(0.8, -0.5)
    v_low = 1.10 * V_BASE / K_LIM / 2.0

    # holds of the feasible-reference tests (Top-level testbench, Tests)
    print("holds at the feasible limit")
    hold = Case("top_cut_hold", 6.0, 1.0, 1080.0, hold_ref, 1.0, d)
    rule_hold, source_hold = report(hold, note)
    report(Case("top_cut_highgrid", 6.0, 1.1, 2.0 * v_low, 1.0 + 0j, 1.0, d), note)
    report(Case("top_cut_scr3_zg0", 3.0, 1.0, 1080.0, hold_ref, 0.0, d), note)
    report(Case("top_cut_zg_commit, before the commit", 6.0, 1.0, 1080.0, hold_ref, 0.0, d), note)
    report(Case("top_cut_zg_commit, after the commit", 6.0, 1.0, 1080.0, hold_ref, 1.0, d), note)
    report(Case("top_cut_zg_twice", 6.0, 1.0, 1080.0, hold_ref, 2.0, d), note)

    # windup holds and releases, Z_g 0 and no damping share
    print("\ntop_windup")
    report(Case("hold at 2 x 540 V", 6.0, 1.0, 1080.0, complex(0, -0.8), 0.0))
    report(Case("release1 at 2 x 680 V", 6.0, 1.0, 1360.0, complex(0, -0.8), 0.0))
    report(Case("release2 at 2 x 540 V", 6.0, 1.0, 1080.0, 0j, 0.0))

    # export of top_export_unbal before the sag
    print("\ntop_export_unbal")
    report(Case("export 0.8 pu on 1042 V before the sag", 6.0, 1.0, 1042.0, 0.8 + 0j, 0.0))
    export_in_sag(0.5, 0.8, d)

    # the lag of the reference in use, the judged windows of the tests
    print(f"\nlag of the reference in use, k_cut_lag {K_CUT_LAG:g}, the current taken to follow it at once")
    steps = int(600.0 - v_low) + 1
    ramp = [2.0 * (600.0 - (600.0 - v_low) * k / steps) for k in range(1, steps + 1)]
    rows = [("top_cut_hold", 6.0, 1.0, 1.0, hold_ref, [1080.0] * 200, 0.05, 0),
            ("top_cut_zg_twice", 6.0, 1.0, 2.0, hold_ref, [1080.0] * 200, 0.05, 0),
            ("top_cut_scr3_zg0", 3.0, 1.0, 0.0, hold_ref, [1080.0] * 960, 0.1, 0),
            ("top_cut_highgrid", 6.0, 1.1, 1.0, 1.0 + 0j, ramp + [2.0 * v_low] * 200, 0.05, steps)]
    for name, scr, grid, scale, reference, links, tolerance, lead in rows:
        case = Case(name, scr, grid, links[-1], reference, scale, d)
        final = case.fixed_point()
        final = final[0] / final[1]
        trace, _ = lag_run(case, [(link, reference) for link in links], reference)
        first = settled_from(trace, final, tolerance)
        print(f"  {name}: {abs(trace[lead + 80] - final):.4f} pu from the fixed point at hold tick 80, "
              f"within {tolerance} pu from hold tick {first - lead if first is not None else 'never'}")

    # Z_g committed in hold tick 80
    before = Case("", 6.0, 1.0, 1080.0, hold_ref, 0.0, d)
    trace, lagging = lag_run(before, [(1080.0, hold_ref)] * 80, hold_ref)
    after = Case("", 6.0, 1.0, 1080.0, hold_ref, 1.0, d)
    final = after.fixed_point()
    final = final[0] / final[1]
    trace, _ = lag_run(after, [(1080.0, hold_ref)] * 120, trace[-1], lagging)
    first = settled_from(trace, final, 0.05)
    print(f"  top_cut_zg_commit: {abs(trace[80] - final):.4f} pu from the new fixed point 80 ticks after the commit, "
          f"within 0.05 pu from tick {first if first is not None else 'never'} after it")

    # windup: 100 ticks of hold at -0.8 pu, then the two releases
    windup = Case("top_windup", 6.0, 1.0, 1080.0, complex(0, -0.8), 0.0)
    hold_trace, lagging = lag_run(windup, [(1080.0, complex(0, -0.8))] * 100, complex(0, -0.8))
    for name, link, reference in (("release1", 1360.0, complex(0, -0.8)), ("release2", 1080.0, 0j)):
        start = hold_trace[-1]
        trace, lagging = lag_run(windup, [(link, reference)] * 120, start, lagging)
        bound = max(0.2 * abs(reference - start), 0.05)
        first = settled_from(trace, reference, bound)
        print(f"  top_windup {name}: from {start.real:+.4f} {start.imag:+.4f}j pu, within {bound:.4f} pu of "
              f"{reference.real:+.2f} {reference.imag:+.2f}j pu from tick {first}, {abs(trace[40] - reference):.4f} pu "
              f"away at tick 40")
        hold_trace, lagging = lag_run(windup, [(1080.0, complex(0, -0.8))] * 100, trace[-1], lagging)

    # fastest move the inductance allows after the link step of top_cut_hold
    print("\nphysical reach in top_cut_hold, whole inductance, converter voltage within VLIM")
    before = Case("", 6.0, 1.0, 1300.0, hold_ref, 1.0).fixed_point()
    for tolerance in (0.09, 0.05):
        ticks = physical_reach(hold, before[0], rule_hold, tolerance)
        reached = f"{ticks:.1f} ticks at the least" if ticks is not None else "not within 120 ticks"
        print(f"  from {hold_ref.real:+.3f} {hold_ref.imag:+.3f}j pu to within {tolerance} pu of the rule: {reached}")
    v_need = abs(hold.converter_voltage(source_hold))
    print(f"  margin that holds the current there: VLIM {hold.vlim:.4f} less {v_need:.4f} pu, "
          f"so {OMEGA * TICK_S / (L1 + L2 + hold.z_grid.imag) * (hold.vlim - v_need):.4f} pu a tick outwards")


if __name__ == "__main__":
    main()
