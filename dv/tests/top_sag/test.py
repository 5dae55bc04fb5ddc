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


def listed_cases(test_dir):
    listed = []
    for line in (test_dir / "runs").read_text().splitlines():
        scr = re.search(r"\+scr=(\S+)", line)
        retained = re.search(r"\+retained=(\S+)", line)
        if scr and retained:
            listed += [(float(scr.group(1)), float(level)) for level in retained.group(1).split(",")]
    return listed


def required(scr, retained):
    return scr >= 6.0 and retained >= 0.5


def main(build, test_dir):
    try:
        cases = read_cases(build)
    except ValueError as error:
        print(error)
        return 1
    cases.sort(key=lambda case: (float(case["scr"]), -float(case["retained"])))

    # print the matrix
    print(f"{'SCR':>5} {'retained':>9} {'ride-through':>13} {'peak current':>13} {'min link':>9}  states")
    for case in cases:
        print(f"{float(case['scr']):5.1f} {float(case['retained']):7.2f} pu {case['ride']:>13} "
              f"{float(case['ipeak']):10.3f} pu {float(case['vdcmin']):7.1f} V  {case['states']}")
    misses = [case for case in cases if case["ride"] != "yes"]
    print("misses:" if misses else "misses: none")
    for case in misses:
        kind = "required" if required(float(case["scr"]), float(case["retained"])) else "reported"
        print(f"  SCR {case['scr']}, {case['retained']} pu retained ({kind}): {case['note']}")

    # match every listed case to exactly one result
    status = 0
    found = [(float(case["scr"]), round(float(case["retained"]), 2)) for case in cases]
    for scr, retained in listed_cases(test_dir):
        count = found.count((scr, round(retained, 2)))
        if count != 1:
            print(f"SCR {scr:g}, {retained:g} pu retained: {count} results, expected 1")
            status = 1
    if len(found) != len(listed_cases(test_dir)):
        print(f"{len(found)} results for {len(listed_cases(test_dir))} listed cases")
        status = 1

    # judge the required cases
    if not any(required(scr, retained) for scr, retained in listed_cases(test_dir)):
        print("no required case listed, the matrix is reported only")
    failed = [case for case in cases
              if required(float(case["scr"]), float(case["retained"])) and case["ride"] != "yes"]
    if failed:
        print(f"{len(failed)} required cases did not ride through")
        status = 1
    print(f"sag matrix check {'passed' if status == 0 else 'failed'}")
    return status


if __name__ == "__main__":
    sys.exit(main(Path(sys.argv[1]), Path(__file__).resolve().parent))
