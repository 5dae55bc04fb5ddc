"""Figures of the start and ride-through tests against their bounds"""
import math
import re
import sys
import time
from pathlib import Path

from verdict import Verdict

LINE = re.compile(r"RIDE name=(\w+) value=(\S+) bound=(\S+) kind=(max|min) required=([01])")
MODEL = Path(__file__).resolve().parents[1] / "model"

# misses of every figure and Judge of this check
VERDICT = Verdict()


def read_figures(build):
    paths = sorted(build.glob("run*/ride.txt"))
    if not paths:
        raise ValueError(f"no ride.txt in {build}")
    figures = {}
    for path in paths:
        for line in path.read_text().splitlines():
            match = LINE.fullmatch(line.strip())
            if not match:
                raise ValueError(f"{path}: unparsed line '{line}'")
            name, value, bound, kind, required = match.groups()
            figures[name] = (float(value), float(bound), kind, required == "1")
    return figures


def met(value, bound, kind):
    return value <= bound if kind == "max" else value >= bound


def compare_model(build):
    logs = sorted(build.glob("run*/tick*.log"))
    print(f"{len(logs)} tick logs in {build}")
    if not logs:
        print("no tick logs")
        return 1
    started = time.time()
    sys.path.insert(0, str(MODEL))
    from imb_model import compare

    status = compare.main([str(path) for path in logs])
    print(f"model comparison {'passed' if status == 0 else 'failed'} in {time.time() - started:.1f} s")
    return status


def main(build, names, report=False, extra=None):
    build = Path(build)
    status = judge_figures(build, names, report, extra)
    if status != 0 and VERDICT.count() == 0:
        VERDICT.fail("the check failed without a named figure")
    VERDICT.write(build)
    return status


def judge_figures(build, names, report, extra):
    try:
        figures = read_figures(build)
    except ValueError as error:
        VERDICT.fail(error)
        print(error)
        return 1

    # print every figure and judge the required ones again
    status = 0
    print(f"{'figure':<40} {'value':>10} {'bound':>12}  verdict")
    for name, (value, bound, kind, required) in figures.items():
        verdict = "met" if met(value, bound, kind) else ("MISSED" if required else "missed, reported")
        sign = "<=" if kind == "max" else ">="
        print(f"{name:<40} {value:10.4f} {sign} {bound:9.4f}  {verdict}")
        if required and not met(value, bound, kind):
            VERDICT.miss(name)
            status = 1
        if required and report:
            VERDICT.fail(f"{name}: marked required in a reported test")
            print(f"{name}: marked required in a reported test")
            status = 1
    missing = [name for name in names if name not in figures]
    for name in missing:
        VERDICT.fail(f"missing figure {name}")
        print(f"missing figure {name}")
    if missing:
        status = 1
    print(f"figure check {'passed' if status == 0 else 'failed'}")

    # judge the figures that test.py computes from the plant
    if extra is not None:
        before = VERDICT.count()
        try:
            if extra(build) != 0:
                status = 1
                if VERDICT.count() == before:
                    VERDICT.fail("the check of test.py failed without a named figure")
        except ValueError as error:
            VERDICT.fail(error)
            print(error)
            status = 1

    if compare_model(build) != 0:
        VERDICT.fail("model comparison failed")
        status = 1
    return status


# rows of the phase-jump table of the testbench: phase a, phase b, jump, K_NEG
JUMP_TABLE = [(0.3, 0.7, 30, 0.0), (0.3, 0.7, 30, 2.5), (0.1, 1.0, 25, 0.0), (0.1, 1.0, 25, 2.5)]


def jump_names(scr, rows):
    names = []
    for row in rows:
        a, b, jump, k_neg = JUMP_TABLE[row]
        prefix = f"scr{scr}_a{round(10 * a)}_b{round(10 * b)}_j{jump}_k{round(10 * k_neg)}_"
        fields = ["peak_in_sag_pu", "peak_after_pu", "sag_entered", "normal_at_end", "trip", "loss_of_sync"]
        if k_neg == 0.0:
            fields += ["in_40ms_pu", "in_100ms_pu"]
        names += [prefix + field for field in fields]
    return names


# Feasible-reference rule (doc/cc.rst, Feasible reference): the source
# voltage v_s = v - Z_g i seen through the programmed grid impedance, the
# steady-state voltage v* = v_s + (R + jX + Z_g) i* of a reference, scaled
# radially onto VLIM' = VLIM - |v-| - d - v_margin where it is longer, and
# the current (v_p - v_s) / (R + jX + Z_g), bounded by IMAX - |I-|. d is the
# damping share, which is 0 in a steady balanced state unless a case gives
# it. With Z_g = 0 (the reset value) the rule works on the filter voltage v.
DOC = Path(__file__).resolve().parents[2] / "doc"
BANK_ROW = re.compile(r"\s*(\d+)\s+``(\w+)``\s+(Q\d+\.\d+)\s+(0x[0-9A-Fa-f_]+)\s")
RULE_WORDS = {"regs_cc.rst": ["x_dec", "r_ss", "r_g", "x_g", "v_margin", "k_damp_lpf"],
              "regs_outer.rst": ["IMAX", "i_floor"]}


def q_value(text, fmt):
    whole, frac = (int(part) for part in fmt[1:].split("."))
    width = 32 if whole + frac == 32 else 18
    word = int(text.replace("_", ""), 16) & ((1 << width) - 1)
    if word >> (width - 1):
        word -= 1 << width
    return word / (1 << frac)


def doc_bank(name):
    """Reset values of a coefficient bank by lower-case name, from its table in doc/"""
    values = {}
    for line in (DOC / name).read_text().splitlines():
        match = BANK_ROW.match(line)
        if match:
            values[match.group(2).lower()] = q_value(match.group(4), match.group(3))
    return values


def rule_values():
    """Register values that the rule needs, as doc/ states their reset values"""
    values = {}
    for name, words in RULE_WORDS.items():
        bank = doc_bank(name)
        for word in words:
            if word.lower() not in bank:
                raise ValueError(f"doc/{name} has no reset value of {word}")
            values[word] = bank[word.lower()]
    text = (DOC / "regs_mod.rst").read_text()
    match = re.search(r"``K_LIM``\s*-\s*[\d:]+\s*-\s*(0x[0-9A-Fa-f_]+)\s*-\s*(Q\d+\.\d+)", text)
    if not match:
        raise ValueError("doc/regs_mod.rst has no reset value of K_LIM")
    values["K_LIM"] = q_value(match.group(1), match.group(2))
    return values


def rule_current(v, i_ref, vlim, reg, v_neg=0.0, i_neg=0.0, z_g=0j, i_now=0j, damping=0.0):
    """Current of the rule in the frame of v (a real magnitude) with the grid
    current i_now in the same frame: (i, cut, ilim)"""
    z = complex(reg["r_ss"], reg["x_dec"]) + z_g
    v_source = v - z_g * i_now
    v_allowed = max(vlim - v_neg - damping - reg["v_margin"], 0.0)
    v_star = v_source + z * i_ref
    current, cut = i_ref, False
    if abs(v_star) > v_allowed:
        current, cut = (v_star * v_allowed / abs(v_star) - v_source) / z, True
    i_allowed = max(reg["IMAX"] - i_neg, 0.0)
    ilim = abs(current) > i_allowed
    if ilim:
        current *= i_allowed / abs(current)
    return current, cut, ilim


class Plant:
    """Fundamental-frequency plant of the testbench from the P line of cut.txt"""

    def __init__(self, fields):
        self.__dict__.update(fields)
        z_grid = 1.0 / self.scr if self.scr > 0 else 0.0
        r_grid = z_grid / math.sqrt(1.0 + self.x_over_r ** 2)
        self.z_grid = complex(r_grid, r_grid * self.x_over_r)
        self.z_out = complex(self.r2, self.l2) + self.z_grid
        self.z_conv = complex(self.r1, self.l1)

    def steady(self, i_ref, link_v, reg, v_base, grid=None, z_g=0j, damping=0.0):
        """Fixed point of the rule with the grid impedance z_g on this plant:
        current, cut, current limit, |vc|, |converter voltage|, VLIM"""
        source = self.grid if grid is None else grid
        vlim = reg["K_LIM"] * link_v / v_base

        # Relax slowly, because with z_g = 0 the rule answers a change of its
        # own current through the grid with a loop gain of up to about 3.
        i_grid = 0j
        for _ in range(4000):
            vc = source + self.z_out * i_grid
            turn = vc / abs(vc)
            current, cut, ilim = rule_current(abs(vc), i_ref, vlim, reg, z_g=z_g, i_now=i_grid / turn,
                                              damping=damping)
            step = current * turn - i_grid
            i_grid += 0.2 * step
        if abs(step) > 1e-9:
            raise ValueError(f"the rule has no fixed point on the plant (last step {abs(step):.2e} pu)")
        vc = source + self.z_out * i_grid
        turn = vc / abs(vc)
        current, cut, ilim = rule_current(abs(vc), i_ref, vlim, reg, z_g=z_g, i_now=i_grid / turn, damping=damping)
        i_conv = i_grid + 1j * self.cf * vc
        return current, cut, ilim, abs(vc), abs(vc + self.z_conv * i_conv), vlim


def read_cut(build):
    """Records of cut.txt: plant, limits, tick records, samples and figures"""
    paths = sorted(build.glob("run*/cut.txt"))
    if not paths:
        raise ValueError(f"no cut.txt in {build}")
    data = {"P": None, "L": None, "C": {}, "W": {}, "S": {}, "E": {}, "F": {}}
    for path in paths:
        for line in path.read_text().splitlines():
            parts = line.split()
            if not parts or parts[0] == "#":
                continue
            kind = parts[0]
            try:
                if kind in ("P", "L"):
                    data[kind] = {key: float(value) for key, value in (part.split("=") for part in parts[1:])}
                elif kind == "C":
                    data["C"].setdefault(parts[1], []).append([float(value) for value in parts[2:]])
                elif kind == "W":
                    data["W"].setdefault(parts[1], []).append([float(value) for value in parts[2:]])
                elif kind == "S":
                    data["S"][parts[1]] = [float(value) for value in parts[2:]]
                elif kind == "E":
                    data["E"][parts[1]] = int(parts[2])
                elif kind == "F":
                    data["F"][parts[1]] = float(parts[2])
                else:
                    raise ValueError
            except ValueError:
                raise ValueError(f"{path}: unparsed line '{line}'") from None
    if data["P"] is None or data["L"] is None:
        raise ValueError("cut.txt has no plant or limit line")
    return data


# columns of a C record after the phase
C_TICK, C_TIME, C_ID, C_IQ, C_VC, C_LINK, C_ID_REF, C_IQ_REF, C_VALID, C_CUT_D, C_CUT_Q, C_ILIM = range(12)
C_LIMIT, C_BACKSTOP = 14, 15


class Judge:
    """Collects the figures of the rule and judges them like ride.txt"""

    def __init__(self):
        self.status = 0
        self.lines = []

    def figure(self, name, value, bound, kind="max", required=True):
        good = met(value, bound, kind)
        verdict = "met" if good else ("MISSED" if required else "missed, reported")
        sign = "<=" if kind == "max" else ">="
        print(f"{name:<40} {value:10.4f} {sign} {bound:9.4f}  {verdict}")
        if required and not good:
            VERDICT.miss(name)
            self.status = 1

    def fail(self, text):
        VERDICT.fail(text)
        print(text)
        self.status = 1


def setup_rule(build):
    """Read cut.txt and the register values, print them, check K_LIM, X and IMAX"""
    data = read_cut(build)
    reg = rule_values()
    print("register values of the rule (reset values of doc/): " +
          ", ".join(f"{name} {value:.6f}" for name, value in reg.items()))
    judge = Judge()
    limits = data["L"]
    for name, key in (("K_LIM", "k_lim"), ("x_dec", "x_dec"), ("IMAX", "imax")):
        if abs(reg[name] - limits[key]) > 1e-5:
            judge.fail(f"{name} {reg[name]:.6f} in doc/ but {limits[key]:.6f} in the package")
    # a case that leaves Z_g alone relies on its reset value of 0
    if reg["r_g"] != 0.0 or reg["x_g"] != 0.0:
        judge.fail(f"Z_g resets to {reg['r_g']} + j {reg['x_g']} pu in doc/, not 0")
    return data, reg, judge, Plant(data["P"]), limits["v_base"]


def tick_rule(record, reg, v_base, z_g=0j):
    """Current of the rule for one C record, from its filter voltage, grid current and link"""
    vlim = reg["K_LIM"] * record[C_LINK] / v_base
    i_ref = complex(record[C_ID_REF], record[C_IQ_REF])
    i_now = complex(record[C_ID], record[C_IQ])
    return rule_current(record[C_VC], i_ref, vlim, reg, z_g=z_g, i_now=i_now)


def follow_rule(records, reg, v_base, first, z_g=0j):
    """Largest distance from the rule current from tick first on, the worst tick and the cut share"""
    worst, worst_tick, cuts, judged = 0.0, -1, 0, 0
    for record in records:
        current, cut, _ = tick_rule(record, reg, v_base, z_g)
        if record[C_TICK] < first:
            continue
        judged += 1
        cuts += cut
        distance = abs(complex(record[C_ID], record[C_IQ]) - current)
        if distance > worst:
            worst, worst_tick = distance, int(record[C_TICK])
    return worst, worst_tick, cuts / max(judged, 1)


def mean_current(records, first, last):
    chosen = [complex(r[C_ID], r[C_IQ]) for r in records if first <= r[C_TICK] <= last]
    return sum(chosen) / max(len(chosen), 1)


def cut_summary(build):
    """Print each phase of cut.txt: ticks, flags and the mean current"""
    data = read_cut(build)
    for phase, records in data["C"].items():
        flagged = sum(1 for r in records if r[C_CUT_D] or r[C_CUT_Q])
        ilim = sum(1 for r in records if r[C_ILIM])
        invalid = sum(1 for r in records if not r[C_VALID])
        limit = sum(1 for r in records if r[C_LIMIT])
        mean = mean_current(records, 0, len(records))
        print(f"{phase}: {len(records)} ticks, cut flag in {flagged}, current limit won in {ilim}, cut not valid in "
              f"{invalid}, vector limit in {limit}, mean grid current {mean.real:.4f} {mean.imag:+.4f}j pu")
    return 0
