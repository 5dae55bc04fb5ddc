"""Figures of the start and ride-through tests against their bounds"""
import re
import sys
import time
from pathlib import Path

LINE = re.compile(r"RIDE name=(\w+) value=(\S+) bound=(\S+) kind=(max|min) required=([01])")
MODEL = Path(__file__).resolve().parents[1] / "model"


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


def main(build, names, report=False):
    build = Path(build)
    try:
        figures = read_figures(build)
    except ValueError as error:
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
            status = 1
        if required and report:
            print(f"{name}: marked required in a reported test")
            status = 1
    missing = [name for name in names if name not in figures]
    for name in missing:
        print(f"missing figure {name}")
    if missing:
        status = 1
    print(f"figure check {'passed' if status == 0 else 'failed'}")

    if compare_model(build) != 0:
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
