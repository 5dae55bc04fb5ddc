#!/usr/bin/env python3
"""Modulator vectors against float expectations"""
import math
import sys
import time
from pathlib import Path

CMP_TOLERANCE = 2
SCALE_TOLERANCE = 4.0 / 65536
LEVEL_DEADBAND = 2e-5
MARGIN = 1.0 - 2.0 ** -14

# what every class of vector must show: limit, compare saturation, zero clamp
CLASS_RULES = {
    "sector": {"limit": 0, "sat": 0},
    "overmod": {"limit": 1, "sat": 0},
    "zero_clamp": {"limit": 0, "sat": 0, "zclamp": 1},
    "sequences": {"limit": 0, "sat": 0},
    "backstop": {"limit": 1, "sat": 1},
}


def expect(case, t_half):
    """Float modulator from the unit's specification."""
    c = math.cos(2 * math.pi * case["theta"])
    s = math.sin(2 * math.pi * case["theta"])
    vp, vn = case["vp"], case["vn"]
    alpha = (case["vpd"] * c - case["vpq"] * s + case["vnd"] * c + case["vnq"] * s
             + case["damp_alpha"])
    beta = (case["vpd"] * s + case["vpq"] * c - case["vnd"] * s + case["vnq"] * c
            + case["damp_beta"])

    # vector limit, angle kept
    magnitude = math.hypot(alpha, beta)
    limit_value = case["k_lim"] * (vp + vn)
    limited = magnitude > limit_value
    if limited:
        alpha, beta = alpha * limit_value / magnitude, beta * limit_value / magnitude

    # inverse Clarke and min-max zero sequence
    phases = [alpha, -alpha / 2 + math.sqrt(3) / 2 * beta, -alpha / 2 - math.sqrt(3) / 2 * beta]
    high, low = max(phases), min(phases)
    v0_mm = -(high + low) / 2

    # neutral-point offset signed by the current sensitivity
    currents = [case["ia"], case["ib"], case["ic"]]
    sensitivity = sum(-i if v + v0_mm >= 0 else i for v, i in zip(phases, currents))
    offset = case["k_np"] * (vp - vn) * (1 if sensitivity < 0 else -1)

    # zero sequence kept inside both half-links
    v0 = v0_mm + offset
    z_low, z_high = -vn - low, vp - high
    zclamp = v0 > z_high or v0 < z_low
    v0 = z_high if v0 > z_high else z_low if v0 < z_low else v0

    # compare values and levels
    result = {"limit": int(limited), "zclamp": int(zclamp), "cmp": [], "upper": [],
              "phase": [], "sat": 0, "requested": phases, "margin": abs(magnitude - limit_value),
              "vector": limited, "scale": limit_value / magnitude if magnitude else 1.0}
    for v in phases:
        phase = v + v0
        duty = phase / vp if phase >= 0 else -phase / vn
        count = duty * MARGIN * t_half
        if count >= t_half + 0.5:
            result["sat"] = 1
        result["cmp"].append(min(t_half, max(0, math.floor(count + 0.5))))
        result["upper"].append(int(phase >= 0))
        result["phase"].append(phase)
    result["limit"] |= result["sat"]
    return result


def main():
    started = time.time()
    build = Path(sys.argv[1])
    logs = sorted(build.glob("run*/mod.log"))
    if not logs:
        print("no modulator log found")
        return 1

    errors = 0
    vectors = 0
    worst_cmp = 0
    worst_line = 0.0
    worst_scale = 0.0

    def error(text):
        nonlocal errors
        errors += 1
        if errors <= 30:
            print(f"  {text}")

    for path in logs:
        lines = path.read_text().splitlines()
        t_half = None
        case = None
        for line in lines:
            parts = line.split()
            if parts[0] == "T":
                t_half = int(parts[1])
            elif parts[0] == "V":
                names = ("vp", "vn", "vpd", "vpq", "vnd", "vnq", "damp_alpha", "damp_beta",
                         "theta", "ia", "ib", "ic", "k_np", "k_lim")
                case = dict(zip(names, map(float, parts[2:])))
                case["name"] = parts[1]
            elif parts[0] == "S":
                vectors += 1
                cmp_seen = [int(v) for v in parts[1:4]]
                upper_seen = [(int(parts[4]) >> p) & 1 for p in range(3)]
                sat_seen, limit_seen, zclamp_seen = (int(v) for v in parts[5:8])
                scale_seen = int(parts[9]) / 65536
                sat_cur_seen = int(parts[10])
                want = expect(case, t_half)
                name = case["name"]

                # compare values and levels
                for p in range(3):
                    if abs(want["phase"][p]) > LEVEL_DEADBAND and upper_seen[p] != want["upper"][p]:
                        error(f"{name}: phase {p} upper {upper_seen[p]}, expected {want['upper'][p]}")
                    worst_cmp = max(worst_cmp, abs(cmp_seen[p] - want["cmp"][p]))
                    if abs(cmp_seen[p] - want["cmp"][p]) > CMP_TOLERANCE:
                        error(f"{name}: phase {p} compare {cmp_seen[p]}, expected {want['cmp'][p]}")

                # flags against the float expectation and the class rule
                if want["margin"] > 1e-4 and limit_seen != want["limit"]:
                    error(f"{name}: applied limit {limit_seen}, expected {want['limit']}")
                if sat_seen != want["sat"]:
                    error(f"{name}: compare saturation {sat_seen}, expected {want['sat']}")
                # limit scale and backstop fed back to imb_cc
                if want["margin"] > 1e-4:
                    scale_want = want["scale"] if want["vector"] else 1.0
                    worst_scale = max(worst_scale, abs(scale_seen - scale_want))
                    if abs(scale_seen - scale_want) > SCALE_TOLERANCE:
                        error(f"{name}: limit scale {scale_seen:.6f}, expected {scale_want:.6f}")
                if sat_cur_seen != want["sat"]:
                    error(f"{name}: backstop flag {sat_cur_seen}, expected {want['sat']}")
                rules = CLASS_RULES[name.rsplit("_", 1)[0].rstrip("_0123456789")]
                seen = {"limit": limit_seen, "sat": sat_seen, "zclamp": zclamp_seen}
                for key, value in rules.items():
                    if seen[key] != value:
                        error(f"{name}: {key} {seen[key]}, the vector class needs {value}")

                # line voltages applied by the compare values
                if not want["sat"]:
                    applied = [cmp_seen[p] / t_half * (case["vp"] if upper_seen[p] else -case["vn"])
                               for p in range(3)]
                    requested = want["requested"]
                    for p, q in ((0, 1), (1, 2), (2, 0)):
                        deviation = abs((applied[p] - applied[q]) - (requested[p] - requested[q]))
                        worst_line = max(worst_line, deviation)
                        if deviation > 2.5 * max(case["vp"], case["vn"]) / t_half:
                            error(f"{name}: line voltage {p}{q} off by {deviation:.5f} pu")

    print(f"{vectors} vectors checked")
    print(f"worst compare difference {worst_cmp} clocks, worst line-voltage error {worst_line:.6f} pu")
    print(f"worst limit scale error {worst_scale * 65536:.2f} LSB of Q2.16")
    print(f"{errors} errors, wall time {time.time() - started:.1f} s")
    if errors or vectors == 0:
        print("FAILED")
        return 1
    print("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
