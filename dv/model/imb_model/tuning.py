"""Default current-loop gains"""
import argparse
import math
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import replace

import numpy as np

from . import ride_cases
from .loop import (ClosedLoop, LoopGains, PlantParams, cut_response, simulate_recovery,
                   simulate_sag, simulate_step)
from .ride import V_MARGIN, reset_bank

TARGET_OVERSHOOT = 0.05
MARGIN_OVERSHOOT = 0.03
SCR_SWEEP = (2.0, 3.0, 6.0, 10.0, 20.0, math.inf)
SCR_STEP = (3.0, 6.0, 20.0, math.inf)
MODE_RADIUS_MAX = 0.97

# operating point of the cut loop: the hold reference cut onto VLIM'
CUT_REFERENCE = 0.8 - 0.5j
CUT_VLIM = 1.107 - V_MARGIN
CUT_LAGS = tuple(2.0**-n for n in range(1, 8))
CUT_GRIDS = ((1.5, 0.0), (2.0, 0.0), (3.0, 0.0), (6.0, 0.0), (12.0, 0.0), (6.0, 1.0), (3.0, 1.0))
CUT_MODE_MAX = 0.995
CUT_SCR = 3.0
CUT_SCR_MARGIN = 2.0

# Tuned defaults and the fractional bits of their bank words
DEFAULT_GAINS = LoopGains(kp=1.0, ki_ts=2.0**-10, kd=2.0, l_dec=0.14, k_ff=0.5)
FRACTION_BITS = {"kp": 14, "ki_ts": 18, "kd": 14, "l_dec": 14, "k_ff": 14}
BANK_NAMES = {"kp": "kp", "ki_ts": "ki_ts", "kd": "k_d", "l_dec": "x_dec", "k_ff": "k_ff"}


def bank_word(gains, name):
    return round(getattr(gains, name) * (1 << FRACTION_BITS[name])) & 0x3FFFF


def bank_words(gains):
    return {BANK_NAMES[name]: bank_word(gains, name) for name in FRACTION_BITS}


def quantized(gains):
    """Gains as the engine sees them after rounding to their bank words."""
    values = {name: round(getattr(gains, name) * (1 << bits)) / (1 << bits)
              for name, bits in FRACTION_BITS.items()}
    return replace(gains, **values)


def mode_radius(params, gains):
    """Largest pole radius among the oscillatory modes (the LCL resonance)."""
    matrix, _ = ClosedLoop(params, gains, substeps=1).affine_map()
    poles = np.linalg.eigvals(matrix)
    fast = poles[np.abs(np.angle(poles)) > 0.15]
    return float(np.max(np.abs(fast))) if len(fast) else 0.0, float(np.max(np.abs(poles)))


def evaluate(gains, substeps=4):
    steps = {scr: simulate_step(PlantParams(scr=scr), gains, substeps=substeps)
             for scr in SCR_STEP}
    radii = [mode_radius(PlantParams(scr=scr), gains) for scr in SCR_SWEEP]
    return {
        "gains": gains,
        "overshoot": steps[6.0].overshoot,
        "worst": max(result.overshoot for result in steps.values()),
        "rise": steps[6.0].rise_time,
        "mode_radius": max(r[0] for r in radii),
        "radius": max(r[1] for r in radii),
    }


def _evaluate_point(point):
    kp, kd, ki_ts, k_ff = point
    return evaluate(LoopGains(kp=kp, ki_ts=ki_ts, kd=kd, k_ff=k_ff))


def search(jobs=8):
    """Grid search. Keep gains whose worst step overshoot over SCR 3 to a stiff grid is
    within the margin and whose resonance is damped at every SCR, then take the
    strongest integrator and the least worst overshoot."""
    points = [(kp, kd, ki_ts, k_ff)
              for kp in (1.0, 1.25, 1.5)
              for kd in (1.2, 1.6, 2.0)
              for ki_ts in (0.0005, 0.001, 0.002, 0.004)
              for k_ff in (0.5, 0.75, 1.0)]
    with ProcessPoolExecutor(jobs) as pool:
        results = list(pool.map(_evaluate_point, points, chunksize=2))
    allowed = [r for r in results if r["mode_radius"] <= MODE_RADIUS_MAX and r["radius"] < 1.0
               and r["worst"] <= MARGIN_OVERSHOOT]
    allowed.sort(key=lambda r: (-r["gains"].ki_ts, r["worst"]))
    return allowed


def _ride_step(point):
    kp, ki_ts, k_ff = point
    bank = replace(reset_bank(), kp=kp, kp_n=kp, ki_ts=ki_ts,
                   ki_ts_n=ki_ts, k_ff=k_ff, k_track=ki_ts / kp)
    return point, ride_cases.current_step(bank).figures


def _ride_link(point):
    bank = ride_cases.with_outer(reset_bank(),
                                 kp_dc=point[0], ki_ts_dc=point[1])
    return point, [case(bank) for case in (ride_cases.outer_windup, ride_cases.night_start,
                                            ride_cases.bare_capacitor_sag)]


def ride_search(jobs=2):
    """Step overshoot of the whole law over kp, ki_ts and k_ff, then the DC-link
    cases over KP_DC and KI_TS_DC, each with the other reset values."""
    steps = [(kp, ki_ts, k_ff) for kp in (1.0, 1.25) for ki_ts in (0.001, 0.0015, 0.002, 0.003)
             for k_ff in (0.5, 0.75, 1.0)]
    links = [(kp_dc, ki_ts_dc) for kp_dc in (0.3, 0.6, 1.0, 1.5)
             for ki_ts_dc in (0.00176, 0.01, 0.02, 0.03)]
    with ProcessPoolExecutor(jobs) as pool:
        print("current step of 0.2 pu at SCR 6 (kp = kp_n, ki_ts = ki_ts_n, k_track = ki_ts / kp)")
        for (kp, ki_ts, k_ff), figures in pool.map(_ride_step, steps):
            print(f"  kp {kp:.2f} ki_ts {ki_ts:.4f} k_ff {k_ff:.2f}: overshoot "
                  f"{100 * figures['overshoot']:.1f} %, 90 % after {figures['rise_ticks']} ticks, "
                  f"limited {figures['limited']} ticks", flush=True)
        print("DC link: IMAX release near Voc, night start, bare-capacitor sag")
        for (kp_dc, ki_ts_dc), results in pool.map(_ride_link, links):
            release, night, bare = results
            print(f"  KP_DC {kp_dc:.2f} KI_TS_DC {ki_ts_dc:.5f}: release within 2 % after "
                  f"{release.figures['settle_ticks']} ticks, night start ends at "
                  f"{night.figures['v_end']:.0f} V, bare capacitor within 2 % after "
                  f"{bare.figures['settle_ticks']} ticks (peak {bare.figures['v_max']:.0f} V), "
                  f"{sum(r.passed for r in results)} of 3 pass", flush=True)


LINK_PAIRS = ((1.0, 0.02), (1.0, 0.1), (1.0, 0.12), (1.2, 0.12), (1.3, 0.1), (1.3, 0.12),
              (1.4, 0.12), (1.5, 0.12), (2.0, 0.12))


def _ride_pv_link(pair):
    bank = ride_cases.with_outer(reset_bank(), kp_dc=pair[0], ki_ts_dc=pair[1])
    return pair, [(name, case(bank)) for name, case in ride_cases.all_cases()]


def link_search(jobs=2):
    """Every case of the whole law over KP_DC and KI_TS_DC, the restart on the PV curve first."""
    print("DC link: restart at the PV open-circuit voltage, bare-capacitor sag, night start, "
          "and every other case")
    with ProcessPoolExecutor(jobs) as pool:
        for (kp_dc, ki_ts_dc), results in pool.map(_ride_pv_link, LINK_PAIRS):
            figures = dict(results)
            restart = figures["restart_voc"].figures
            bare = figures["bare_capacitor"].figures
            required = [name for name, result in results if result.required]
            failed = [name for name in required if not figures[name].passed]
            missed = [name for name, result in results if not result.required and not result.passed]
            print(f"  KP_DC {kp_dc:.2f} KI_TS_DC {ki_ts_dc:.4f}: restart within 2 % from tick "
                  f"{restart['settle_ticks']} (bound {restart['settle_bound']}), bare capacitor "
                  f"from {bare['settle_ticks']} (peak {bare['v_max']:.0f} V), night start from "
                  f"{figures['night_start'].figures['settle_ticks']}, "
                  f"{len(required) - len(failed)} of {len(required)} required pass, failing "
                  f"{', '.join(failed) or 'none'}, reported misses {', '.join(missed) or 'none'}",
                  flush=True)


def _ride_track(k_track):
    bank = replace(reset_bank(), k_track=k_track)
    return k_track, [case(bank) for case in (ride_cases.night_start, ride_cases.kff_commit_step,
                                             ride_cases.overmodulation)]


def track_search(jobs=2):
    """The start, commit and overmodulation cases over k_track, with the other reset values."""
    values = [2.0**-n for n in range(10, 3, -1)]
    print("k_track: night start, k_ff commit at 1 pu export, overmodulation")
    with ProcessPoolExecutor(jobs) as pool:
        for k_track, (night, commit, over) in pool.map(_ride_track, values):
            errors = ", ".join(f"{commit.figures[f'error_{label}']:.3f}"
                               for label in ("before", "up", "down"))
            print(f"  k_track 2^{round(math.log2(k_track))}: night start within 2 % after "
                  f"{night.figures['settle_ticks']} ticks, commit errors {errors} pu, "
                  f"overmodulation tracking error {over.figures['track_error']:.3f} pu",
                  flush=True)


CUT_CASES = ("night_start", "cut_night", "cut_night_floor", "cut_hold", "cut_sag1ph",
             "cut_start", "cut_highgrid", "cut_hold_top", "cut_recover", "windup")
CUT_POINTS = ([("k_cut_lag", 2.0**-n) for n in (4, 5, 7)]
              + [("k_damp_lpf", 2.0**-n) for n in (4, 6, 8)]
              + [("k_vn_lpf", 2.0**-n) for n in (6, 10)]
              + [("v_margin", value) for value in (0.007, 0.028)]
              + [("i_floor", value) for value in (0.0, 0.02)])


def _ride_cut(point):
    name, value = point
    bank = reset_bank()
    if name:
        bank = replace(bank, **{name: value})
    cases = dict(ride_cases.all_cases())
    return point, [(case, cases[case](bank)) for case in CUT_CASES]


def cut_search(jobs=2):
    """The feasible-reference cases with one new word moved from its reset value at a time."""
    print("feasible-reference cases, one word moved at a time (k_cut_lag 1 is no lag)")
    with ProcessPoolExecutor(jobs) as pool:
        for (name, value), results in pool.map(_ride_cut, [("", 0.0)] + CUT_POINTS):
            label = f"{name} {value:.4g}" if name else "reset values"
            failed = [case for case, result in results if not result.passed]
            figures = dict(results)
            print(f"  {label}: {len(results) - len(failed)} of {len(results)} pass"
                  f"{', failing ' + ', '.join(failed) if failed else ''}; night run "
                  f"{figures['cut_night'].figures['v_max']:.0f} V, floor run "
                  f"{figures['cut_night_floor'].figures['v_min']:.0f} V, hold miss "
                  f"{figures['cut_hold_top'].figures['worst_miss']:.3f} pu, start peak "
                  f"{figures['cut_start'].figures['peak']:.3f} pu", flush=True)


def cut_loop_point(point):
    scr, share, lag = point
    params = PlantParams(scr=scr, r1=0.005, r2=0.005)
    z_grid = share * complex(params.grid_r, params.grid_x)
    result = cut_response(params, quantized(DEFAULT_GAINS), CUT_VLIM, lag,
                          complex(0.005, DEFAULT_GAINS.l_dec), z_grid, CUT_REFERENCE, ticks=0)
    return point, result


def cut_loop(jobs=2):
    """Largest radius of the modes of the rule over the lag gain, grid strength and Z_g."""
    points = [(scr, share, lag) for scr, share in CUT_GRIDS for lag in CUT_LAGS]
    table = {}
    with ProcessPoolExecutor(jobs) as pool:
        for point, result in pool.map(cut_loop_point, points):
            table[point] = result
    print("rule loop: largest radius of the modes that move the reference in use")
    print("  SCR  Z_g   " + "  ".join(f"2^{round(math.log2(lag)):<4d}" for lag in CUT_LAGS))
    for scr, share in CUT_GRIDS:
        cells = "  ".join(f"{table[(scr, share, lag)].mode_radius:.4f}" for lag in CUT_LAGS)
        print(f"  {scr:<4g} {'grid' if share else '0':<5} {cells}", flush=True)
    return table


def sensitivity(gains, substeps=8):
    """Overshoot at SCR 6 with each gain moved by 20 % and at other grid strengths."""
    rows = []
    for name in ("kp", "ki_ts", "kd", "k_ff"):
        for factor in (0.8, 1.2):
            moved = replace(gains, **{name: getattr(gains, name) * factor})
            result = simulate_step(PlantParams(scr=6.0), moved, substeps=substeps)
            rows.append((f"{name} x{factor}", result.overshoot))
    for scr in (3.0, 10.0, 20.0, math.inf):
        result = simulate_step(PlantParams(scr=scr), gains, substeps=substeps)
        rows.append((f"SCR {scr:g}", result.overshoot))
    sag = simulate_sag(PlantParams(scr=6.0), gains, substeps=substeps)
    rows.append(("sag to 0.5 pu, peak current error", sag))
    for k in (1.0, 2.0):
        result = simulate_step(PlantParams(scr=6.0), replace(gains, sogi_k=k), substeps=substeps)
        rows.append((f"DSOGI k {k:g}", result.overshoot))
    return rows


def report(gains):
    gains = quantized(gains)
    print(f"gains: Kp {gains.kp:.4f}  Ki Ts {gains.ki_ts:.6f}  K_d {gains.kd:.4f}  "
          f"X_dec {gains.l_dec:.4f}  K_ff {gains.k_ff:.4f}")
    print("words: " + "  ".join(f"{name} 0x{word:05X}" for name, word in bank_words(gains).items()))
    nominal = simulate_step(PlantParams(scr=6.0), gains, substeps=16)
    radii = [mode_radius(PlantParams(scr=scr), gains) for scr in SCR_SWEEP]
    print(f"SCR 6 step: overshoot {100 * nominal.overshoot:.2f} %  rise {1e6 * nominal.rise_time:.0f} us"
          f"  settle (2 %) {1e3 * nominal.settle_time:.1f} ms  q-axis peak {100 * nominal.cross_peak:.1f} %")
    for scr, (mode, whole) in zip(SCR_SWEEP, radii):
        print(f"SCR {scr:g}: resonant-mode radius {mode:.3f}  largest pole {whole:.4f}")
    for name, value in sensitivity(gains):
        if name.startswith("sag"):
            print(f"{name}: {value:.3f} pu")
        else:
            print(f"{name}: overshoot {100 * value:.2f} %")

    # hold iq -0.8 pu at a vector limit of 1.05 pu for 100 ticks, then release
    for k_track in (0.0, gains.k_track):
        result = simulate_recovery(PlantParams(scr=6.0), replace(gains, k_track=k_track))
        print(f"limit recovery, k_track {k_track:g}: {result.limited_ticks} ticks limited, "
              f"iq {result.release_value:.3f} pu at the release, overshoot "
              f"{100 * result.overshoot:.1f} %, within 20 % after {result.settle_ticks:.0f} ticks")
    return nominal


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--search", action="store_true", help="run the grid search first")
    parser.add_argument("--ride", action="store_true",
                        help="run the search on the model of the whole control law")
    parser.add_argument("--link", action="store_true",
                        help="run every case over the DC-link gains")
    parser.add_argument("--track", action="store_true",
                        help="run the start, commit and overmodulation cases over k_track")
    parser.add_argument("--cut", action="store_true",
                        help="run the feasible-reference cases over the words of the cut")
    parser.add_argument("--cut-loop", action="store_true",
                        help="print the mode radius of the rule over the lag gain")
    parser.add_argument("--jobs", type=int, default=8)
    args = parser.parse_args(argv)

    if args.ride:
        ride_search(min(args.jobs, 2))
        return 0
    if args.link:
        link_search(min(args.jobs, 2))
        return 0
    if args.track:
        track_search(min(args.jobs, 2))
        return 0
    if args.cut:
        cut_search(min(args.jobs, 2))
        return 0
    if args.cut_loop:
        cut_loop(min(args.jobs, 2))
        return 0
    if args.search:
        print("searching gains")
        ranked = search(args.jobs)
        for result in ranked[:10]:
            g = result["gains"]
            print(f"  Kp {g.kp:.2f} K_d {g.kd:.2f} Ki Ts {g.ki_ts:.4f} K_ff {g.k_ff:.2f}: "
                  f"overshoot {100 * result['overshoot']:.2f} % at SCR 6, worst "
                  f"{100 * result['worst']:.2f} %, rise {1e6 * result['rise']:.0f} us, "
                  f"mode radius {result['mode_radius']:.3f}")
    nominal = report(DEFAULT_GAINS)
    return 0 if nominal.overshoot <= TARGET_OVERSHOOT else 1


if __name__ == "__main__":
    sys.exit(main())
