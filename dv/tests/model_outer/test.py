#!/usr/bin/env python3
"""Outer loop of the integer model against its real-number equations"""
import math
import random
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from imb_model.ctrl import CtrlModel, TickInputs  # noqa: E402
from imb_model.outer import OuterCheck  # noqa: E402
from imb_model.tables import TableError  # noqa: E402
from imb_model.ticklog import Tick  # noqa: E402

TICKS = 2400
BANK_TICKS = 48
OSR = 256
NORM = (20 << 27) | (1 << 25) | OSR
BOUNDS = (5e-4, 2e-4, 2e-4, 2e-4)
PEAK_EXCESS = 1e-4
SYNC_BANK = [0, 0x8000, 0, 0x8000, 0, 0x8000, 0xF146, 0xB5EB, 0xE6666, 0x11999A, 0x5A82,
             0x1999A, 0x141B3, 0x71C7, 0x16C1, 0x15555, 0x1999A, 40, 200]
CC_BANK = [0, 0xC000] * 6 + [0x4000, 0x100, 0x8F6, 0x2000, 0x8000, 0x180000, 0x200000, 0, 0,
                             0x4000, 0x100, 0, 0, 0x70F, 0x1F8F1, 0x2000]
MOD_BANK = [0, 0x8000, 0, 0x8000, 0x1279A, 0x4000]


def q_word(value):
    return round(value * (1 << 20)) & 0xFFFFFFFF


def coef_word(value, scale=1 << 14):
    return round(value * scale) & 0x3FFFF


def raw_word(value, full_scale):
    cube = OSR ** 3
    return round(max(-1.0, min(1.0, value / full_scale)) * cube) & 0xFFFFFFFF


def outer_bank(rng):
    """A bank inside the ranges of doc/regs_outer.rst, IMAX over its whole range."""
    return ([q_word(rng.uniform(1.6, 2.4)), coef_word(rng.uniform(0.5, 4.0)),
             coef_word(rng.uniform(0.0, 0.01), 1 << 20), q_word(rng.uniform(-1.5, 1.5)),
             coef_word(rng.uniform(0.0, 4.0)), q_word(rng.uniform(0.95, 1.05)),
             q_word(rng.uniform(0.0, 1.9))]
            + [q_word(rng.uniform(0.0, 1.0)) for _ in range(4)]
            + [coef_word(rng.uniform(-4.0, 4.0)) for _ in range(4)]
            + [coef_word(rng.uniform(-2.0, 2.0))])


def outer_cfg(rng):
    enter = rng.uniform(0.8, 0.92)
    mode = (rng.random() < 0.5) << 1 | (rng.random() < 0.9) << 2
    return ([mode, q_word(enter), q_word(enter + rng.uniform(0.02, 0.08)), rng.randrange(0, 40)]
            + [q_word(rng.uniform(0.05, 0.8)) for _ in range(4)]
            + [rng.choice((0, rng.randrange(1, 400))) for _ in range(4)])


def frame(rng, tick, grid):
    """Raw words of a grid with the given positive and negative sequence."""
    theta = 50.0 * 62.5e-6 * tick
    raw = [0] * 12
    for phase in range(3):
        angle = 2 * math.pi * (theta - phase / 3)
        voltage = grid["v_pos"] * math.cos(angle) + grid["v_neg"] * math.cos(-angle + 1.0)
        current = 0.5 * math.cos(angle - 0.3)
        raw[phase] = raw_word(voltage, 2.0)
        raw[3 + phase] = raw_word(current, 3.0)
        raw[6 + phase] = raw_word(current + rng.uniform(-0.01, 0.01), 3.0)
    raw[9] = raw_word(grid["vp"], 2.0)
    raw[10] = raw_word(grid["vn"], 2.0)
    return raw


started = time.time()
try:
    model = CtrlModel()
except (TableError, OSError) as error:
    print(f"model cannot be built: {error}")
    print("TEST FAILED")
    sys.exit(1)

# run random outer ticks with the integer model and check each against the float
print(f"{TICKS} ticks, a new outer bank and grid every {BANK_TICKS} ticks")
rng = random.Random(5)
check = OuterCheck()
grid = {"v_pos": 1.0, "v_neg": 0.0, "vp": 1.05, "vn": 1.05}
banks = {"sync": SYNC_BANK, "cc": CC_BANK, "mod": MOD_BANK, "outer": outer_bank(rng)}
cfg = outer_cfg(rng)
model.reset()
for tick in range(TICKS):
    if tick % BANK_TICKS == 0 and tick >= 400:
        banks = dict(banks, outer=outer_bank(rng))
        cfg = outer_cfg(rng)
        grid = {"v_pos": rng.uniform(0.1, 1.1), "v_neg": rng.uniform(0.0, 0.4),
                "vp": rng.uniform(0.6, 1.4), "vn": rng.uniform(0.6, 1.4)}
    inputs = TickInputs(raw=frame(rng, tick, grid), norm=NORM, run=int(tick >= 4),
                        outer_phase=(tick + 1) % 4, t_half=5000, banks=banks, outer_cfg=cfg)
    out = model.run_tick(inputs)
    check(Tick(tick, inputs.run, inputs.outer_phase, 0, banks=banks, outer_cfg=cfg), model, out)
    if tick % 600 == 0:
        print(f"  tick {tick}: supervisor state {model.outer.state}")

failures = 0
print(f"outer references against the real-number model over {check.ticks} outer ticks:")
for name, error, limit in zip(check.NAMES, check.worst, BOUNDS):
    print(f"  {name:12s} largest difference {error:.2e} (bound {limit:g})")
    if error > limit:
        failures += 1
print(f"  peak current |I+| + |I-| above IMAX with d >= 0.1 pu: at most {check.excess:.2e} pu "
      f"(bound {PEAK_EXCESS:g})")
if check.excess > PEAK_EXCESS:
    failures += 1
print(f"  largest id+ difference in {check.worst_case}")
for fault in check.faults[:10]:
    print(f"  {fault}")
failures += len(check.faults)

print(f"wall time {time.time() - started:.1f} s")
if failures:
    print(f"TEST FAILED ({failures} checks)")
    sys.exit(1)
print("TEST PASSED")
