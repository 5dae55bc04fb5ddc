#!/usr/bin/env python3
"""CORDIC model self-test"""
import math
import random
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from imb_model.cordic import cordic  # noqa: E402

ONE = 1 << 20
failures = 0


def fail(message):
    global failures
    failures += 1
    if failures <= 20:
        print(f"  {message}")


def wrap_turns(value):
    return (value + 0.5) % 1.0 - 0.5


started = time.time()
rng = random.Random(11)

# check rotation of the unit vector and of random vectors
print("rotation, 20000 cases")
for count in range(20000):
    z = rng.randrange(-(1 << 19), 1 << 19)
    if count % 2:
        x, y = ONE, 0
    else:
        x, y = rng.randrange(-(1 << 23), 1 << 23), rng.randrange(-(1 << 23), 1 << 23)
    angle = 2 * math.pi * z / ONE
    rx, ry, rz = cordic("CORDIC_ROT", x, y, z)
    bound = 2 + 2e-6 * math.hypot(x, y)
    ex = x * math.cos(angle) - y * math.sin(angle)
    ey = x * math.sin(angle) + y * math.cos(angle)
    if abs(rx - ex) > bound or abs(ry - ey) > bound or rz != 0:
        fail(f"rot {x} {y} {z}: {rx} {ry} {rz} expected {ex:.1f} {ey:.1f}")

# check magnitude and angle bounds
print("vectoring, 20000 cases")
for _ in range(20000):
    scale = 1 << rng.randrange(12, 27)
    x, y = rng.randrange(-scale, scale), rng.randrange(-scale, scale)
    if x == 0 and y == 0:
        continue
    magnitude, ry, angle = cordic("CORDIC_VEC", x, y, 0)
    size = math.hypot(x, y)
    if abs(magnitude - size) > 1.25 + 2e-7 * size or ry != 0:
        fail(f"vec magnitude {x} {y}: {magnitude} expected {size:.1f}")
    error = abs(wrap_turns(angle / ONE - math.atan2(y, x) / (2 * math.pi))) * ONE
    if error > 1 + 65536 / size or not -(1 << 19) <= angle < (1 << 19):
        fail(f"vec angle {x} {y}: {angle}")

# check quotients and the special cases
print("linear vectoring, 20000 cases")
for _ in range(20000):
    x = rng.randrange(1, 1 << 31)
    y = rng.randrange(-(1 << 31), 1 << 31)
    _, _, quotient = cordic("CORDIC_LIN", x, y, 0)
    exact = y / x * ONE
    clipped = max(-(1 << 31), min((1 << 31) - 1, exact))
    if abs(quotient - clipped) > 0.5 + 2e-6 * abs(exact):
        fail(f"lin {x} {y}: {quotient} expected {exact:.1f}")
for x in (300 * ONE // 1000, ONE, 2 * ONE):
    _, _, quotient = cordic("CORDIC_LIN", x, ONE, 0)
    if abs(quotient - ONE * ONE / x) > 4:
        fail(f"reciprocal of {x}: {quotient}")
specials = [((5, 0), 0), ((0, 0), 0), ((0, 7), (1 << 31) - 1), ((-3, 7), (1 << 31) - 1),
            ((0, -7), -(1 << 31)), ((-3, -7), -(1 << 31))]
for (x, y), expected in specials:
    if cordic("CORDIC_LIN", x, y, 0)[2] != expected:
        fail(f"lin special {x} {y}")

print(f"wall time {time.time() - started:.1f} s")
if failures:
    print(f"TEST FAILED ({failures} errors)")
    sys.exit(1)
print("TEST PASSED")
