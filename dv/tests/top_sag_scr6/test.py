#!/usr/bin/env python3
"""Balanced-sag matrix table"""
import re
import sys
from pathlib import Path

FIELD = re.compile(r"(\w+)=(\S+)")


def read_cases(folder):
    cases = []
    for path in sorted(folder.glob("run*/sag.txt")):
        for line in path.read_text().splitlines():
            if not line.startswith("SAG "):
                raise ValueError(f"{path}: unparsed line '{line}'")
            fields = dict(FIELD.findall(line.split(" note=")[0]))
            fields["note"] = line.split(" note=", 1)[1] if " note=" in line else "-"
            cases.append(fields)
    return cases


def expected_cases(test_dir):
    count = 0
    for line in (test_dir / "runs").read_text().splitlines():
        match = re.search(r"\+retained=(\S+)", line)
        if match:
            count += len(match.group(1).split(","))
    return count


def required(case):
    return float(case["scr"]) >= 6.0 and float(case["retained"]) >= 0.5


def main():
    build = Path(sys.argv[1])
    test_dir = Path(__file__).resolve().parents[1] / build.name
    own = build.name

    # gather every group of the matrix present in the build
    rows, missing = [], []
    for folder in sorted(build.parent.glob("top_sag_*")):
        try:
            cases = read_cases(folder)
        except ValueError as error:
            print(error)
            return 1
        if not cases:
            missing.append(folder.name)
        rows += [(folder.name, case) for case in cases]
    rows.sort(key=lambda row: (float(row[1]["scr"]), -float(row[1]["retained"])))

    print(f"{'SCR':>5} {'retained':>9} {'ride-through':>13} {'peak current':>13} {'min link':>9}  states")
    for _, case in rows:
        print(f"{float(case['scr']):5.1f} {float(case['retained']):7.2f} pu {case['ride']:>13} "
              f"{float(case['ipeak']):10.3f} pu {float(case['vdcmin']):7.1f} V  {case['states']}")
    if missing:
        print(f"no results yet from {', '.join(missing)}")

    misses = [case for _, case in rows if case["ride"] != "yes"]
    print("misses:" if misses else "misses: none")
    for case in misses:
        kind = "required" if required(case) else "reported"
        print(f"  SCR {case['scr']}, {case['retained']} pu retained ({kind}): {case['note']}")

    # judge this folder's own cases
    own_cases = [case for folder, case in rows if folder == own]
    want = expected_cases(test_dir)
    status = 0
    if len(own_cases) != want:
        print(f"{own}: {len(own_cases)} cases reported, {want} listed in runs")
        status = 1
    failed = [case for case in own_cases if required(case) and case["ride"] != "yes"]
    if failed:
        print(f"{own}: {len(failed)} required cases did not ride through")
        status = 1
    print(f"sag matrix check {'passed' if status == 0 else 'failed'} for {own}")
    return status


sys.exit(main())
