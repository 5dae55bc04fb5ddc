#!/usr/bin/env python3
"""Modulator vectors against the integer model and float expectations"""
import math
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from imb_model import pkg  # noqa: E402
from imb_model.cordic_port import CordicPort  # noqa: E402
from imb_model.ctrl import ModUnit  # noqa: E402
from imb_model.engine import to_signed, to_unsigned  # noqa: E402
from imb_model.tables import TableError  # noqa: E402

CMP_TOLERANCE = 2
DV_TOLERANCE = 2e-4
# bound on the error of the limited vector from the 14-bit factor c of the
# discriminant, 2^-16 / VLIM+ pu, which grows past DV_TOLERANCE below 0.1 pu
C_ROUNDING = 2.0 ** -16
SHARE_TOLERANCE = 1e-4
LEVEL_DEADBAND = 2e-5
MARGIN = 1.0 - 2.0 ** -14
FLAG_MARGIN = 1e-4
Q_ONE = float(1 << 20)

# what every class of vector must show: flags, the outcome of the limit and
# whether the anchor lies outside VLIM+
CLASS_RULES = {
    "sector": {"limit": 0, "sat": 0, "branch": "none", "anchor": "inside"},
    "overmod": {"limit": 1, "sat": 0, "branch": "segment", "anchor": "inside"},
    "zero_clamp": {"limit": 0, "sat": 0, "zclamp": 1, "branch": "none"},
    "sequences": {"limit": 0, "sat": 0, "branch": "none"},
    "backstop": {"limit": 1, "sat": 1, "branch": "none"},
    "segment": {"limit": 1, "sat": 0, "branch": "segment", "anchor": "inside"},
    "radial": {"limit": 1, "sat": 0, "branch": "segment", "anchor": "inside"},
    "scaled": {"limit": 1, "sat": 0, "branch": "scaled", "anchor": "outside"},
    "scaled_inside": {"limit": 0, "sat": 0, "branch": "none", "anchor": "outside"},
    "inside": {"limit": 0, "sat": 0, "branch": "none", "anchor": "inside"},
    "both": {"limit": 1, "sat": 0, "branch": "segment"},
    "small": {"limit": 1, "branch": "segment", "anchor": "inside"},
    "edge": {"limit": 1, "sat": 0},
    "zero": {"limit": 1, "branch": "zero"},
    "backstop_neg": {"branch": "none"},
}

# outcomes and anchor positions that the vectors of one run must reach together
BRANCHES = ("none", "segment", "scaled", "zero", "backstop", "cmp")
ANCHORS = ("inside", "outside")


def positive_limit(request, anchor, limit):
    """Float limit of the positive vector inside VLIM+: (d, q, scaled, limited, margins).

    The request moves towards the anchor, scaled radially onto VLIM+ first,
    to where the segment leaves VLIM+.
    """
    magnitude = math.hypot(*anchor)
    scale = 1.0 if magnitude <= limit else limit / magnitude
    base = (anchor[0] * scale, anchor[1] * scale)
    d = (request[0] - base[0], request[1] - base[1])
    length = d[0] ** 2 + d[1] ** 2
    b = base[0] * d[0] + base[1] * d[1]
    c = max(0.0, limit ** 2 - base[0] ** 2 - base[1] ** 2)
    outside = math.hypot(*request) > limit
    t = 1.0
    if outside and length > 0:
        t = min(1.0, (math.sqrt(b * b + length * c) - b) / length)
    margins = [abs(math.hypot(*request) - limit)]
    anchor_margin = abs(magnitude - limit)
    return (base[0] + t * d[0], base[1] + t * d[1], magnitude > limit, outside, margins,
            anchor_margin)


def expect(case, t_half):
    """Float modulator from the unit's specification."""
    c = math.cos(2 * math.pi * case["theta"])
    s = math.sin(2 * math.pi * case["theta"])
    vp, vn = case["vp"], case["vn"]
    vlim = case["k_lim"] * (vp + vn)
    d, q = case["vpd"], case["vpq"]

    # share of the positive sequence, without the proportional part of v-
    damp_a, damp_b = abs(case["damp_alpha"]), abs(case["damp_beta"])
    damp_bound = max(damp_a, damp_b) + min(damp_a, damp_b) / 2
    vn_share = math.hypot(case["vbd"], case["vbq"])
    limit = max(0.0, vlim - vn_share - damp_bound)

    # move the request towards the anchor
    d_lim, q_lim, scaled, outside, margins, anchor_margin = positive_limit(
        (d, q), (case["vad"], case["vaq"]), limit)
    if limit == 0.0:
        branch = "zero"
    elif outside:
        branch = "scaled" if scaled else "segment"
    else:
        branch = "none"

    # total vector and the radial backstop
    alpha = d_lim * c - q_lim * s + case["vnd"] * c + case["vnq"] * s + case["damp_alpha"]
    beta = d_lim * s + q_lim * c - case["vnd"] * s + case["vnq"] * c + case["damp_beta"]
    magnitude = math.hypot(alpha, beta)
    margins.append(abs(magnitude - vlim))
    backstop = magnitude > vlim
    delta = (0.0, 0.0)
    if backstop:
        delta = (alpha * (vlim / magnitude - 1), beta * (vlim / magnitude - 1))
        alpha, beta = alpha * vlim / magnitude, beta * vlim / magnitude
    dv_d = d_lim - d + delta[0] * c + delta[1] * s
    dv_q = q_lim - q - delta[0] * s + delta[1] * c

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
    vector_limit = outside or backstop
    rounding = C_ROUNDING / limit if outside and 0.0 < limit else 0.0
    result = {"rounding": rounding, "limit": int(vector_limit), "zclamp": int(zclamp), "cmp": [], "upper": [],
              "phase": [], "sat": 0, "requested": phases, "margin": min(margins),
              "anchor_margin": anchor_margin,
              "branch": branch, "anchor": "outside" if scaled else "inside",
              "backstop": int(backstop), "dv": (dv_d, dv_q), "positive": int(outside),
              "scaled": int(scaled), "shares": (vn_share, damp_bound, limit)}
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



class Stub:
    """The parts of imb_ctrl that imb_mod reads, driven from one logged vector."""

    class Cc:
        regs = [0] * 64
        anchor_words = (0, 0)

        def anchor(self):
            return self.anchor_words

    class Sync:
        cos_mod_cur = 0
        sin_mod_cur = 0

    def __init__(self):
        self.reg_counts = pkg.register_counts()
        self.cordic = CordicPort()
        self.cc = self.Cc()
        self.sync = self.Sync()


class Inputs:
    def __init__(self, words):
        self.raw = [0] * 12
        for channel, word in zip((9, 10, 6, 7, 8), words[0:5]):
            self.raw[channel] = word
        mant, shift = words[5], words[6]
        self.norm = (shift << 27) | (mant << 9) | 256
        self.sin, self.cos = to_signed(words[7], 18), to_signed(words[8], 18)
        self.cc = [to_signed(word, 32) for word in words[9:17]]
        self.anchor = (to_signed(words[17], 32), to_signed(words[18], 32))
        self.t_half = words[19]
        self.run = 1
        self.banks = {"mod": words[20:]}


def run_model(stub, unit, inputs):
    """One tick of imb_mod. Returns the registers and flags at the shadow request and at done."""
    stub.cordic.reset()
    stub.sync.cos_mod_cur, stub.sync.sin_mod_cur = inputs.cos, inputs.sin
    stub.cc.anchor_words = inputs.anchor
    regs = stub.cc.regs
    vbase_d, vbase_q = unit.VBASE_N
    (regs[30], regs[31], regs[32], regs[33], regs[21], regs[22], regs[vbase_d],
     regs[vbase_q]) = inputs.cc
    unit.start(inputs)
    engine = unit.engine
    done = engine.done_clock()
    last = max(done, max(offset for offset, _, _ in stub.cordic.slots) + stub.cordic.latency) + 1
    seen = {}
    for clock in range(last + 1):
        if clock == unit.shadow_clock:
            seen["R"] = (engine.flag_word, [to_unsigned(v) for v in engine.regs])
        if clock == done:
            seen["D"] = (engine.flag_word, [to_unsigned(v) for v in engine.regs])
        stub.cordic.clock(clock)
        engine.clock(clock, unit)
        unit.side(clock)
        engine.commit_clock()
    return seen


def main():
    started = time.time()
    build = Path(sys.argv[1])
    logs = sorted(build.glob("run*/mod.log"))
    if not logs:
        print("no modulator log found")
        return 1
    try:
        stub = Stub()
        unit = ModUnit(stub)
        # the stub keeps the base vector apart from the reference of imb_cc
        unit.VBASE_N = (62, 63)
    except (TableError, pkg.PackageError, OSError) as error:
        print(f"model cannot be built: {error}")
        return 1

    errors = 0
    vectors = 0
    exact = 0
    worst_cmp = 0
    worst_line = 0.0
    worst_dv = 0.0
    worst_share = 0.0
    branches = dict.fromkeys(BRANCHES, 0)
    anchors = dict.fromkeys(ANCHORS, 0)

    def error(text):
        nonlocal errors
        errors += 1
        if errors <= 30:
            print(f"  {text}")

    for path in logs:
        print(f"reading {path}")
        lines = path.read_text().splitlines()
        t_half = None
        case = None
        seen = None
        for line in lines:
            parts = line.split()
            if parts[0] == "T":
                t_half = int(parts[1])
            elif parts[0] == "V":
                names = ("vp", "vn", "vpd", "vpq", "vnd", "vnq", "damp_alpha", "damp_beta",
                         "theta", "ia", "ib", "ic", "k_np", "k_lim", "vbd", "vbq", "vad", "vaq")
                case = dict(zip(names, map(float, parts[2:])))
                case["name"] = parts[1]
            elif parts[0] == "S":
                vectors += 1
                seen = parts
                cmp_seen = [int(v) for v in parts[1:4]]
                upper_seen = [(int(parts[4]) >> p) & 1 for p in range(3)]
                sat_seen, limit_seen, zclamp_seen = (int(v) for v in parts[5:8])
                flags_seen = int(parts[8], 16)
                dv_seen = [to_signed(int(v, 16), 32) / Q_ONE for v in parts[9:11]]
                backstop_seen, sat_cur_seen = int(parts[11]), int(parts[12])
                shares_seen = [to_signed(int(v, 16), 32) / Q_ONE for v in parts[13:16]]
                want = expect(case, t_half)
                name = case["name"]

                # compare values and levels
                for p in range(3):
                    if abs(want["phase"][p]) > LEVEL_DEADBAND and upper_seen[p] != want["upper"][p]:
                        error(f"{name}: phase {p} upper {upper_seen[p]}, expected {want['upper'][p]}")
                    worst_cmp = max(worst_cmp, abs(cmp_seen[p] - want["cmp"][p]))
                    slack = want["rounding"] * t_half / min(case["vp"], case["vn"])
                    if abs(cmp_seen[p] - want["cmp"][p]) > CMP_TOLERANCE + slack:
                        error(f"{name}: phase {p} compare {cmp_seen[p]}, expected {want['cmp'][p]}")

                # flags and differences fed back to imb_cc
                if want["margin"] > FLAG_MARGIN:
                    if limit_seen != want["limit"]:
                        error(f"{name}: applied limit {limit_seen}, expected {want['limit']}")
                    if backstop_seen != want["backstop"]:
                        error(f"{name}: radial backstop {backstop_seen}, "
                              f"expected {want['backstop']}")
                    if (flags_seen >> 6) & 1 != want["positive"]:
                        error(f"{name}: flag 6 {(flags_seen >> 6) & 1}, "
                              f"expected {want['positive']}")
                    if want["anchor_margin"] > FLAG_MARGIN and (flags_seen >> 7) & 1 != want["scaled"]:
                        error(f"{name}: flag 7 {(flags_seen >> 7) & 1}, expected {want['scaled']}")
                    for axis, value in zip("dq", want["dv"]):
                        difference = abs(dv_seen["dq".index(axis)] - value)
                        worst_dv = max(worst_dv, difference)
                        if difference > DV_TOLERANCE + want["rounding"]:
                            error(f"{name}: dv_{axis} {dv_seen['dq'.index(axis)]:.6f}, "
                                  f"expected {value:.6f}")
                for label, seen_share, value in zip(("vn_share", "damp_share", "vlim_pos"),
                                                    shares_seen, want["shares"]):
                    worst_share = max(worst_share, abs(seen_share - value))
                    if abs(seen_share - value) > SHARE_TOLERANCE:
                        error(f"{name}: {label} {seen_share:.6f}, expected {value:.6f}")
                if sat_seen != want["sat"] or sat_cur_seen != want["sat"]:
                    error(f"{name}: compare saturation {sat_seen} and {sat_cur_seen}, "
                          f"expected {want['sat']}")
                rules = CLASS_RULES[name.rstrip("_0123456789")]
                seen_flags = {"limit": limit_seen, "sat": sat_seen, "zclamp": zclamp_seen}
                for key, value in rules.items():
                    if key in ("branch", "anchor"):
                        if want[key] != value:
                            error(f"{name}: float {key} {want[key]}, the class needs {value}")
                    elif seen_flags[key] != value:
                        error(f"{name}: {key} {seen_flags[key]}, the vector class needs {value}")
                branches[want["branch"]] += 1
                anchors[want["anchor"]] += 1
                branches["backstop"] += backstop_seen
                branches["cmp"] += sat_seen

                # line voltages applied by the compare values
                if not want["sat"]:
                    applied = [cmp_seen[p] / t_half * (case["vp"] if upper_seen[p] else -case["vn"])
                               for p in range(3)]
                    requested = want["requested"]
                    for p, q in ((0, 1), (1, 2), (2, 0)):
                        deviation = abs((applied[p] - applied[q]) - (requested[p] - requested[q]))
                        worst_line = max(worst_line, deviation)
                        bound = 2.5 * max(case["vp"], case["vn"]) / t_half + 2 * want["rounding"]
                        if deviation > bound:
                            error(f"{name}: line voltage {p}{q} off by {deviation:.5f} pu")
                shadow_flags = flags_seen
            elif parts[0] == "I":
                inputs = Inputs([int(word, 10 if index == 19 else 16)
                                 for index, word in enumerate(parts[1:])])
                expected = run_model(stub, unit, inputs)
            elif parts[0] in ("R", "D"):
                flags = int(parts[1], 16)
                words = [int(word, 16) for word in parts[2:]]
                model_flags, model_words = expected[parts[0]]
                where = "shadow" if parts[0] == "R" else "done"
                problems = [f"r{index} {unit.reg_names.get(index, '')} model {value:08x} "
                            f"seen {words[index]:08x}"
                            for index, value in enumerate(model_words) if words[index] != value]
                problems += [f"r{index} not zero" for index in range(len(model_words), len(words))
                             if words[index]]
                if flags != model_flags:
                    problems.append(f"flags model {model_flags:02x} seen {flags:02x}")
                if parts[0] == "D":
                    dv_words = [int(v, 16) for v in seen[9:11]]
                    model_export = [to_unsigned(v) for v in unit.dv_next]
                    if dv_words != model_export:
                        problems.append(f"dv model {model_export} seen {dv_words}")
                    if (int(seen[6]), int(seen[11]), int(seen[12])) != (
                            unit.limit_next, unit.backstop_next, unit.sat_next):
                        problems.append("limit, backstop or compare flag differs from the model")
                    if problems:
                        error(f"{case['name']} at {where}: " + "; ".join(problems[:4]))
                    else:
                        exact += 1
                elif problems:
                    error(f"{case['name']} at {where}: " + "; ".join(problems[:4]))
                elif flags != shadow_flags:
                    error(f"{case['name']}: R flags differ from the S line")

    print(f"{vectors} vectors checked, {exact} match the integer model bit for bit")
    print(f"worst compare difference {worst_cmp} clocks, worst line-voltage error {worst_line:.6f} pu")
    print(f"worst difference fed back to imb_cc {worst_dv:.2e} pu (bound {DV_TOLERANCE:g} "
          f"plus {C_ROUNDING:.3g} / VLIM+)")
    print("limit outcomes: " + ", ".join(f"{name} {count}" for name, count in branches.items()))
    print(f"worst share exported to imb_cc {worst_share:.2e} pu (bound {SHARE_TOLERANCE:g})")
    print("anchors: " + ", ".join(f"{name} {count}" for name, count in anchors.items()))
    for name, count in branches.items():
        if not count:
            error(f"no vector reached the outcome {name}")
    for name, count in anchors.items():
        if not count:
            error(f"no vector had its anchor {name} VLIM+")
    if exact != vectors:
        error(f"{vectors - exact} vectors differ from the integer model")
    print(f"{errors} errors, wall time {time.time() - started:.1f} s")
    if errors or vectors == 0:
        print("FAILED")
        return 1
    print("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
