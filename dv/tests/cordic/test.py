#!/usr/bin/env python3
"""CORDIC log check against a float reference and the bit-exact model"""
import math
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

Q = 1 << 20
Q_LIMIT = (1 << 31) - 64
MODES = {0: "rot", 1: "vec", 2: "lin"}

# error bounds in Q12.20 LSBs, for |v| and |q| in LSBs
ROT_BOUND = (2.0, 2e-6)
MAG_BOUND = (1.25, 2e-7)
ANGLE_BOUND = (1.0, 65536.0)
LIN_BOUND = (0.5, 2e-6)


def signed(value, width=32):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap_turn(value):
    return (value + Q / 2) % Q - Q / 2


class Checker:
    def __init__(self):
        self.errors = 0
        self.count = {"rot": 0, "vec": 0, "lin": 0}
        self.worst = {}

    def error(self, text):
        self.errors += 1
        if self.errors <= 20:
            print(f"  {text}")

    def note(self, name, value):
        self.worst[name] = max(self.worst.get(name, 0.0), value)

    def float_check(self, mode, x, y, z, out):
        ox, oy, oz = out
        self.count[mode] += 1
        where = f"{mode} x {x} y {y} z {z}"
        if mode == "rot":
            angle = 2 * math.pi * signed(z, 20) / Q
            ex = x * math.cos(angle) - y * math.sin(angle)
            ey = x * math.sin(angle) + y * math.cos(angle)
            if max(abs(ex), abs(ey)) < Q_LIMIT:
                bound = ROT_BOUND[0] + ROT_BOUND[1] * math.hypot(x, y)
                error = max(abs(ox - ex), abs(oy - ey))
                self.note("rotation error / bound", error / bound)
                if error > bound:
                    self.error(f"{where}: got ({ox}, {oy}), float ({ex:.1f}, {ey:.1f})")
            if oz != 0:
                self.error(f"{where}: z output {oz} is not zero")
        elif mode == "vec":
            magnitude = math.hypot(x, y)
            if magnitude < Q_LIMIT:
                bound = MAG_BOUND[0] + MAG_BOUND[1] * magnitude
                self.note("magnitude error / bound", abs(ox - magnitude) / bound)
                if abs(ox - magnitude) > bound:
                    self.error(f"{where}: magnitude {ox}, float {magnitude:.1f}")
            if magnitude > 0:
                expected = math.atan2(y, x) / (2 * math.pi) * Q
                error = abs(wrap_turn(oz - expected))
                bound = ANGLE_BOUND[0] + ANGLE_BOUND[1] / magnitude
                self.note("angle error / bound", error / bound)
                if error > bound:
                    self.error(f"{where}: angle {oz}, float {expected:.1f}")
            if oy != 0:
                self.error(f"{where}: y output {oy} is not zero")
        else:
            if y == 0:
                expected = 0
            elif x <= 0:
                expected = (1 << 31) - 1 if y > 0 else -(1 << 31)
            else:
                expected = y / x * Q
            expected = max(-(1 << 31), min((1 << 31) - 1, expected))
            bound = LIN_BOUND[0] + LIN_BOUND[1] * abs(expected)
            self.note("quotient error / bound", abs(oz - expected) / bound)
            if abs(oz - expected) > bound:
                self.error(f"{where}: quotient {oz}, float {expected:.1f}")
            if ox != 0 or oy != 0:
                self.error(f"{where}: x or y output is not zero")


def load_model():
    try:
        from imb_model import cordic  # noqa: PLC0415
    except ImportError as problem:
        print(f"bit-exact check cannot run: {problem}")
        return None
    return cordic


def check_stray(build):
    """A request between slots or by the wrong owner must trip the slot assertion."""
    binary = (build / "obj" / "Vtb").resolve()
    failures = 0
    for case in ("stray", "owner"):
        with tempfile.TemporaryDirectory() as folder:
            result = subprocess.run([str(binary), f"+case={case}", "+seed=1"], cwd=folder,
                                    capture_output=True, text=True, timeout=120, check=False)
        output = result.stdout + result.stderr
        caught = result.returncode != 0 and "outside its slot" in output
        print(f"{case} request: {'reported' if caught else 'NOT reported'}")
        failures += 0 if caught else 1
    return failures


def main():
    started = time.time()
    build = Path(sys.argv[1])
    logs = sorted(build.glob("run*/cordic.log"))
    if not logs:
        print("no CORDIC logs found")
        return 1

    model = load_model()
    checker = Checker()
    mismatches = 0
    for path in logs:
        for line in path.read_text().splitlines():
            parts = line.split()
            if len(parts) != 8 or parts[0] != "O":
                checker.error(f"unparsed line: {line[:40]}")
                continue
            mode = MODES[int(parts[1])]
            x, y, z, ox, oy, oz = (signed(int(word, 16)) for word in parts[2:])
            checker.float_check(mode, x, y, z, (ox, oy, oz))
            if model is not None:
                expected = tuple(model.cordic(int(parts[1]), x, y, z))
                if expected != (ox, oy, oz):
                    mismatches += 1
                    if mismatches <= 20:
                        print(f"  bit-exact {mode} x {x} y {y} z {z}: got {(ox, oy, oz)}, "
                              f"model {expected}")

    print(f"operations: {checker.count}")
    for name, value in sorted(checker.worst.items()):
        print(f"  worst {name}: {value:.3f}")
    print(f"float reference: {checker.errors} outside the bounds")
    if model is not None:
        print(f"bit-exact model: {mismatches} mismatches")
    stray_failures = check_stray(build)
    print(f"wall time {time.time() - started:.1f} s")
    if checker.errors or mismatches or model is None or stray_failures:
        print("FAILED")
        return 1
    print("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
