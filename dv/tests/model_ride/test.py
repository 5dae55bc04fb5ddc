#!/usr/bin/env python3
"""Ride-through cases on the floating-point control law with the reset bank"""
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from imb_model import ride_cases  # noqa: E402
from imb_model.ride import CUT_WORDS, cut_words, reset_bank  # noqa: E402
from verdict import Verdict, slug  # noqa: E402

started = time.time()
failures = []
verdict = Verdict()

# read the reset bank
try:
    bank = reset_bank()
except (OSError, ValueError, AttributeError) as error:
    print(f"reset bank cannot be read: {error}")
    print("TEST FAILED")
    sys.exit(1)
print(f"reset bank: kp {bank.kp:.4f}, ki_ts {bank.ki_ts:.6f}, k_ff {bank.k_ff:.3f}, "
      f"k_d {bank.k_d:.3f}, kp_n {bank.kp_n:.4f}, ki_ts_n {bank.ki_ts_n:.6f}, "
      f"k_track {bank.k_track:.6f}")

# say where each word of the feasible references comes from
held = cut_words()
for _, name, _ in CUT_WORDS:
    source = "register package" if name in held else "model value, not yet in the register package"
    print(f"{name} {getattr(bank, name):.6g} ({source})")


def shown(value):
    if isinstance(value, complex):
        return f"{value.real:.4g}{value.imag:+.4g}j"
    return f"{value:.4g}" if isinstance(value, float) else f"{value}"


# run every case, two at a time
names = [name for name, _ in ride_cases.all_cases()]
jobs = int(os.environ.get("MODEL_JOBS", "2"))
with ProcessPoolExecutor(jobs) as pool:
    for name, result in pool.map(ride_cases.run_case, [(name, bank) for name in names]):
        figures = ", ".join(f"{key} {shown(value)}" for key, value in result.figures.items())
        status = "pass" if result.passed else ("FAIL" if result.required else "miss (reported)")
        print(f"[{time.time() - started:5.1f} s] {name}: {status}. {result.name}: {figures}",
              flush=True)
        for label in result.failed():
            print(f"    not met: {label}")
        if not result.passed and result.required:
            failures.append(name)
            for label in result.failed():
                verdict.miss(f"{name}:{slug(label)}")

print(f"wall time {time.time() - started:.1f} s")
verdict.write(sys.argv[1])
if failures:
    print(f"TEST FAILED ({len(failures)} required cases: {', '.join(failures)})")
    sys.exit(1)
print("TEST PASSED")
