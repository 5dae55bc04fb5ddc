"""Holds at the feasible limit against the current of the rule on the plant"""
import ride_check as rc

# one step of a Q3.14 word
Q14_STEP = 2.0 ** -14

# column of a C record with the damping bound of the plant at the apex
C_DAMP = 16


def grid_impedance(data, plant, name, scale, judge):
    """Z_g that the test means (scale times the grid of the plant), checked against the words written"""
    want = scale * plant.z_grid
    keys = (f"{name}_r_g_pu", f"{name}_x_g_pu")
    if any(key not in data["F"] for key in keys):
        judge.fail(f"cut.txt has no {keys[0]} or {keys[1]}")
        return want
    written = complex(data["F"][keys[0]], data["F"][keys[1]])
    print(f"Z_g {name}: {scale:g} times the grid of SCR {plant.scr:g} (X/R {plant.x_over_r:g}) is "
          f"{want.real:.6f} {want.imag:+.6f}j pu, written {written.real:.6f} {written.imag:+.6f}j pu")
    judge.figure(f"{name}_z_g_word_error_pu", abs(written - want), Q14_STEP)
    return want


def damping_shares(records, reg, lead=()):
    """Damping share of VLIM' in each tick: the bound of the plant at the
    apexes before it through the low pass of doc/cc.rst (gain k_damp_lpf per
    tick), started on the lead records"""
    held = 0.0
    for record in lead:
        held += reg["k_damp_lpf"] * (record[C_DAMP] - held)
    shares = []
    for record in records:
        shares.append(held)
        held += reg["k_damp_lpf"] * (record[C_DAMP] - held)
    return shares


def fixed_point(plant, reference, link, reg, v_base, z_g, label, damping=0.0):
    """Steady state of the rule and the plant together for one Z_g"""
    current, cut, ilim, vc, v_conv, vlim = plant.steady(reference, link, reg, v_base, z_g=z_g, damping=damping)
    print(f"{label}: reference {reference:.3f} pu on {link:.1f} V (VLIM {vlim:.4f} pu), Z_g {z_g:.4f} pu: "
          f"the rule gives {current:.4f} pu in steady state (cut {cut}, current limit {ilim}), |vc| {vc:.4f} pu, "
          f"converter voltage {v_conv:.4f} pu")
    return current, cut


def largest_distance(records, target, first, last):
    """Largest distance of the tick currents from target over ticks first to last, and its tick"""
    worst, tick = 0.0, -1
    for record in records:
        if first <= record[rc.C_TICK] <= last:
            distance = abs(complex(record[rc.C_ID], record[rc.C_IQ]) - target)
            if distance > worst:
                worst, tick = distance, int(record[rc.C_TICK])
    return worst, tick


def drift(records, early, late, width=10):
    """Distance between the mean currents of width ticks from early and from late"""
    return abs(rc.mean_current(records, late, late + width - 1) - rc.mean_current(records, early, early + width - 1))


def judge_hold(judge, records, reg, v_base, plant, z_g, first, last, tolerance, prefix, lead=()):
    """Judge ticks first to last against the fixed point of the rule, and report the rule of each tick"""
    judged = [r for r in records if first <= r[rc.C_TICK] <= last]
    shares = damping_shares(records, reg, lead)
    share = sum(shares[first:last + 1]) / len(judged)
    bounds = [r[C_DAMP] for r in judged]
    print(f"{prefix}: damping bound of the plant {sum(bounds) / len(bounds):.4f} pu on average, "
          f"{max(bounds):.4f} pu at most, damping share of the rule {share:.4f} pu on average")

    reference = complex(records[0][rc.C_ID_REF], records[0][rc.C_IQ_REF])
    link = records[-1][rc.C_LINK]
    target, cut = fixed_point(plant, reference, link, reg, v_base, z_g, prefix, share)
    mean = rc.mean_current(records, first, last)
    print(f"{prefix}: measured mean of ticks {first} to {last}: {mean:.4f} pu")
    judge.figure(f"{prefix}_rule_cuts", float(cut), 1.0, "min")
    worst, tick = largest_distance(records, target, first, last)
    print(f"{prefix}: largest distance from the current of the rule {worst:.4f} pu in tick {tick}")
    judge.figure(f"{prefix}_rule_error_pu", worst, tolerance)

    # the rule of each tick from its own filter voltage, current, link and share
    tick_worst, tick_at, cuts = 0.0, -1, 0
    for record, damping in zip(records, shares):
        if not first <= record[rc.C_TICK] <= last:
            continue
        vlim = reg["K_LIM"] * record[rc.C_LINK] / v_base
        current, tick_cut, _ = rc.rule_current(record[rc.C_VC], reference, vlim, reg, z_g=z_g,
                                               i_now=complex(record[rc.C_ID], record[rc.C_IQ]), damping=damping)
        cuts += tick_cut
        distance = abs(complex(record[rc.C_ID], record[rc.C_IQ]) - current)
        if distance > tick_worst:
            tick_worst, tick_at = distance, int(record[rc.C_TICK])
    print(f"{prefix}: largest distance from the rule of its own tick {tick_worst:.4f} pu in tick {tick_at}")
    judge.figure(f"{prefix}_rule_cut_share", cuts / len(judged), 0.9, "min")
    judge.figure(f"{prefix}_tick_rule_error_pu", tick_worst, tolerance, required=False)
    flagged = sum(1 for r in records if r[rc.C_CUT_D] or r[rc.C_CUT_Q])
    print(f"{prefix}: cut flag of imb_cc in {flagged} of {len(records)} ticks")
    return target


def expect_ticks(judge, data, phase, ticks):
    """Records of one phase, failing when their count is not the case's"""
    records = data["C"].get(phase, [])
    if len(records) != ticks:
        judge.fail(f"{len(records)} {phase} ticks in cut.txt, expected {ticks}")
        return None
    if any(len(record) <= C_DAMP for record in records):
        judge.fail(f"a {phase} record of cut.txt has no damping bound")
        return None
    return records

