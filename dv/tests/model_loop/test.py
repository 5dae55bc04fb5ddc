#!/usr/bin/env python3
"""Current step with the integer model in the loop"""
import math
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from imb_model.ctrl import CtrlModel, TickInputs  # noqa: E402
from imb_model.engine import to_signed  # noqa: E402
from imb_model.loop import OMEGA_BASE, TS, LclPlant, PlantParams  # noqa: E402
from imb_model.tables import TableError  # noqa: E402
from verdict import Verdict  # noqa: E402

SCR = 6.0
HALF_LINK = 1.2
STEP = 0.2
SETTLE_TICKS = 3000
STEP_TICKS = 300
T_HALF = 5000
OSR = 256
NORM = (20 << 27) | (1 << 25) | OSR
TARGET = 0.05
ROTATE = np.exp(2j * math.pi / 3)

BANKS = {
    "sync": [0, 0x8000, 0, 0x8000, 0, 0x8000, 0xF146, 0xB5EB, 0xE6666, 0x11999A, 0x5A82,
             0x1999A, 0x141B3, 0x71C7, 0x16C1, 0x15555, 0x1999A, 160, 1600],
    "cc": [0, 0xC000] * 6 + [0x4000, 0x100, 0x8F6, 0x2000, 0x8000, 0x180000, 0x200000, 0, 0,
                             0x4000, 0x100, 0, 0, 0x70F, 0x1F8F1, 0x2000],
    "mod": [0, 0x8000, 0, 0x8000, 0x1279A, 0x4000],
    "outer": [0x200000, 0x1333, 0x738, 0, 0x8000, 0x100000, 0x100000, 0xE6666, 0x66666, 0, 0,
              0x38000, 0x8000, 0, 0, 0],
}

# take the references from the cc bank (HOST_REF) with the supervisor off
OUTER_CFG = [0x1, 0xE6666, 0xF3333, 200, 0x26666, 0x73333, 0, 0, 600, 4000, 0, 0]
KI_TS_WORD = 13
ID_REF_WORD = 19
FAST_KI_TS = 0x1000
FAST_TICKS = 2000


def raw_word(value, full_scale):
    cube = OSR ** 3
    return round(max(-1.0, min(1.0, value / full_scale)) * cube) & 0xFFFFFFFF


def phases(vector):
    """Phase values of an alpha-beta vector (amplitude-invariant Clarke)."""
    return [(vector * np.conj(ROTATE ** p)).real for p in range(3)]


def frame(plant, state, tick):
    source = np.exp(1j * OMEGA_BASE * TS * tick)
    voltages = phases(plant.pcc_voltage(state, source))
    grid = phases(state[2])
    converter = phases(state[0])
    raw = ([raw_word(v, 2.0) for v in voltages] + [raw_word(i, 3.0) for i in grid]
           + [raw_word(i, 3.0) for i in converter])
    return raw + [raw_word(HALF_LINK, 2.0), raw_word(HALF_LINK, 2.0), 0]


def applied_voltage(shadow):
    """Alpha-beta voltage that a compare set applies for one tick."""
    legs = []
    for phase in range(3):
        duty = shadow[phase] / T_HALF
        legs.append(duty * HALF_LINK if (shadow[3] >> phase) & 1 else -duty * HALF_LINK)
    return (2.0 / 3.0) * (legs[0] + legs[1] * ROTATE + legs[2] * ROTATE ** 2)


started = time.time()
try:
    model = CtrlModel()
except (TableError, OSError) as error:
    print(f"model cannot be built: {error}")
    print("TEST FAILED")
    sys.exit(1)

# run the loop: settle at zero current, then step the d reference
print(f"SCR {SCR:g}, half-links {HALF_LINK} pu, step {STEP} pu after {SETTLE_TICKS} ticks")
plant = LclPlant(PlantParams(scr=SCR), substeps=4)
model.reset()
state = np.array([1j * 0.05, 1.0, 0j], dtype=complex)
applied = 1.0 + 0j
id_seen = []
id_own = []
limited = 0
ki_ts = BANKS["cc"][KI_TS_WORD]
for tick in range(SETTLE_TICKS + STEP_TICKS):
    # settle with a 16 times faster integrator, then return to the default
    BANKS["cc"][KI_TS_WORD] = FAST_KI_TS if tick < FAST_TICKS else ki_ts
    BANKS["cc"][ID_REF_WORD] = round(STEP * (1 << 20)) if tick >= SETTLE_TICKS else 0
    out = model.run_tick(TickInputs(frame(plant, state, tick), NORM, 1, (tick + 1) % 4, T_HALF,
                                    BANKS, outer_cfg=OUTER_CFG))
    for sub in range(plant.substeps):
        t = (tick + sub / plant.substeps) * TS
        state = plant.step(state, applied, np.exp(1j * OMEGA_BASE * t))
    applied = applied_voltage(out.shadow)

    # take the grid current at the next sample, and the controller's own id+
    id_seen.append((state[2] * np.exp(-1j * OMEGA_BASE * TS * (tick + 1))).real)
    id_own.append(to_signed(out.regs["cc"][17], 32) / (1 << 20))
    if tick >= SETTLE_TICKS:
        limited += model.mod.limit_next
    if tick % 1000 == 0:
        print(f"  tick {tick}: sync flags {out.sync_flags:x}, id+ {id_seen[-1]:.4f}")

# Measure the overshoot of the grid current above its reference. The
# decoupled id+ of imb_cc is printed beside it, because the DDSRF cross terms
# of a step make it differ from the grid current for a few dozen ticks.
before = np.mean(id_seen[SETTLE_TICKS - 20:SETTLE_TICKS])
after = np.array(id_seen[SETTLE_TICKS + 1:])
overshoot = (after.max() - STEP) / STEP
rise = int(np.argmax(after >= before + 0.9 * (STEP - before)))
own = np.array(id_own[SETTLE_TICKS + 1:])
print(f"grid current id before the step {before:.4f} pu, peak {after.max():.4f} pu, "
      f"90 % after {rise} ticks")
print(f"overshoot above the reference {100 * overshoot:.2f} %, limited ticks {limited}")
print(f"id+ of imb_cc: peak {own.max():.4f} pu, "
      f"{100 * (own.max() - STEP) / STEP:.2f} % above the reference")

verdict = Verdict()
if overshoot > TARGET:
    print(f"  FAIL overshoot above {100 * TARGET:.0f} %")
    verdict.miss("overshoot")
if limited:
    print("  FAIL the step reached the voltage limit, so it does not test the linear loop")
    verdict.miss("linear_range")

print(f"wall time {time.time() - started:.1f} s")
verdict.write(sys.argv[1])
if verdict.count():
    print("TEST FAILED")
    sys.exit(1)
print("TEST PASSED")
