#!/usr/bin/env python3
"""Engine model self-test"""
import random
import sys
import time
from fractions import Fraction
from math import floor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from imb_model import engine  # noqa: E402

failures = 0


def check(name, seen, expected):
    global failures
    if seen != expected:
        failures += 1
        print(f"  mismatch {name}: seen {seen} expected {expected}")


def reference_mac(a, b, shift, acc, start):
    product = floor(Fraction(a * b, 1 << shift) + Fraction(1, 2)) if shift else a * b
    product = max(-(1 << 35), min((1 << 35) - 1, product))
    total = product if start else max(-(1 << 35), min((1 << 35) - 1, acc + product))
    return total, max(-(1 << 31), min((1 << 31) - 1, total))


started = time.time()

# check rounding ties and saturation points
print("directed arithmetic")
check("tie up", engine.mac(3, 1, 1, 0, 1), (2, 2))
check("tie negative", engine.mac(-3, 1, 1, 0, 1), (-1, -1))
check("tie half", engine.mac(-1, 1, 1, 0, 1), (0, 0))
check("one times one", engine.mac(engine.Q_ONE, 1 << 14, 14, 0, 1), (engine.Q_ONE, engine.Q_ONE))
check("acc saturation", engine.mac((1 << 31) - 1, (1 << 17) - 1, 0, 0, 1),
      ((1 << 35) - 1, (1 << 31) - 1))
check("acc negative saturation", engine.mac(-(1 << 31), (1 << 17) - 1, 0, -(1 << 35), 0),
      (-(1 << 35), -(1 << 31)))
check("b_reg one", engine.b_reg(engine.Q_ONE), 64)
check("b_reg tie", engine.b_reg((1 << 13)), 1)
check("b_reg negative tie", engine.b_reg(-(1 << 13)), 0)
check("b_reg saturation", engine.b_reg(-(1 << 31)), -(1 << 17))
check("clamp high", engine.clamp(10, -5, 5), (5, True))
check("clamp low", engine.clamp(-10, -5, 5), (-5, True))
check("clamp inside", engine.clamp(5, -5, 5), (5, False))

# compare random products with an exact rational reference
print("random arithmetic, 20000 cases")
rng = random.Random(7)
for _ in range(20000):
    a = rng.randrange(-(1 << 31), 1 << 31)
    b = rng.randrange(-(1 << 17), 1 << 17)
    shift = rng.randrange(32)
    acc = rng.randrange(-(1 << 35), 1 << 35)
    start = rng.randrange(2)
    check(f"mac {a} {b} {shift} {acc} {start}", engine.mac(a, b, shift, acc, start),
          reference_mac(a, b, shift, acc, start))

# run a small schedule: y = clamp(0.5 x + c) with a predicated write
print("schedule interpreter")
table = [
    {"mac": 1, "start": 1, "a_src": "A_EXT", "a_idx": 0, "b_src": "B_IMM",
     "b_imm": 1 << 13, "shift": 14},
    {"mac": 1, "a_src": "A_COEF", "a_idx": 0, "b_src": "B_IMM", "b_imm": 1 << 14,
     "shift": 14, "wb": 1, "wb_idx": 1, "lim": 1, "flag_mode": "FL_CLAMP", "flag_idx": 2},
    {"mac": 0},
    {"mac": 0},
    {"mac": 1, "start": 1, "a_src": "A_REG", "a_idx": 1, "b_src": "B_IMM", "b_imm": 1 << 14,
     "shift": 14, "wb": 1, "wb_idx": 2, "pred_en": 1, "pred_pol": 0, "pred_idx": 2},
    {"mac": 1, "start": 1, "a_src": "A_ONE", "b_src": "B_REG", "b_idx": 1, "shift": 14,
     "wb": 1, "wb_idx": 3, "pred_en": 1, "pred_pol": 1, "pred_idx": 8,
     "flag_mode": "FL_SIGN", "flag_idx": 0},
]
limits = {1: (-engine.Q_ONE, engine.Q_ONE)}
reset = [0] * 64
env = engine.StaticEnv(coef=[engine.Q_ONE // 4], a_ext=[engine.Q_ONE], limits=limits, cond=1)
regs, acc, flags = engine.run_schedule(table, reset, env)
check("inside r1", regs[1], 3 * engine.Q_ONE // 4)
check("inside r2", regs[2], 3 * engine.Q_ONE // 4)
check("inside r3", regs[3], engine.Q_ONE * 48 // (1 << 14))
check("inside flags", flags[2], 0)
env = engine.StaticEnv(coef=[engine.Q_ONE * 2], a_ext=[-engine.Q_ONE * 8], limits=limits, cond=0)
regs, acc, flags = engine.run_schedule(table, reset, env)
check("clamped r1", regs[1], -engine.Q_ONE)
check("clamped r2 held", regs[2], 0)
check("clamped r3 held", regs[3], 0)
check("clamped flag", flags[2], 1)
check("sign flag updated without write", flags[0], 1)

# reject a read two steps after a write
print("hazard check")
bad = [dict(table[1]), {"mac": 0}, {"mac": 1, "a_src": "A_REG", "a_idx": 1, "b_src": "B_IMM"}]
try:
    engine.check_table([engine.normalize_step(step) for step in bad])
    check("hazard rejected", False, True)
except engine.ScheduleError as error:
    print(f"  rejected as expected: {error}")

print(f"wall time {time.time() - started:.1f} s")
if failures:
    print(f"TEST FAILED ({failures} mismatches)")
    sys.exit(1)
print("TEST PASSED")
