#!/usr/bin/env python3
"""Default current-loop gains against the overshoot target"""
import re
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from imb_model import tuning  # noqa: E402
from imb_model.loop import PlantParams, simulate_step  # noqa: E402

failures = 0


def fail(message):
    global failures
    failures += 1
    print(f"  FAIL {message}")


def bank_reset(path):
    """Map each field of cc_coef_t to its reset word."""
    text = path.read_text()
    struct = re.search(r"typedef struct packed \{(.*?)\}\s*cc_coef_t;", text, re.S)
    reset = re.search(r"CC_BANK_RESET\s*=\s*\{(.*?)\};", text, re.S)
    if not struct or not reset:
        raise ValueError(f"{path}: cc_coef_t or CC_BANK_RESET not found")
    names = re.findall(r"\]\s*(\w+)\s*;", struct.group(1))
    words = [int(w.replace("_", ""), 16) for w in re.findall(r"32'h([0-9A-Fa-f_]+)", reset.group(1))]
    if len(names) != len(words):
        raise ValueError(f"{path}: {len(names)} fields but {len(words)} reset words")
    return dict(zip(names, words))


started = time.time()
gains = tuning.quantized(tuning.DEFAULT_GAINS)
words = tuning.bank_words(gains)

# step at SCR 6 against the specification's limit
print("step at SCR 6")
result = simulate_step(PlantParams(scr=6.0), gains, substeps=16)
print(f"  overshoot {100 * result.overshoot:.2f} %, rise {1e6 * result.rise_time:.0f} us")
if result.overshoot > tuning.TARGET_OVERSHOOT:
    fail(f"overshoot {100 * result.overshoot:.2f} % above 5 %")

# resonance damped at every grid strength
print("resonant poles over SCR")
for scr in tuning.SCR_SWEEP:
    mode, whole = tuning.mode_radius(PlantParams(scr=scr), gains)
    print(f"  SCR {scr:g}: {mode:.3f}, largest pole {whole:.4f}")
    if mode > tuning.MODE_RADIUS_MAX or whole >= 1.0:
        fail(f"SCR {scr:g}: pole radius {mode:.3f} / {whole:.4f}")

# values in the tuning document
print("tuning document")
doc = (ROOT / "doc" / "tuning.rst").read_text()
for name, word in words.items():
    if not re.search(rf"``{name}``\s*\n\s*-[^\n]*\n\s*- 0x{word:05X}", doc):
        fail(f"doc/tuning.rst does not give {name} as 0x{word:05X}")

# reset values of the imb_cc bank
print("imb_cc bank reset values")
try:
    reset = bank_reset(ROOT / "rtl" / "pkg" / "imb_reg_cc.svh")
    for name, word in words.items():
        if name not in reset:
            fail(f"cc_coef_t has no field {name}")
        elif reset[name] & 0x3FFFF != word:
            fail(f"CC_BANK_RESET {name} is 0x{reset[name]:05X}, tuned default 0x{word:05X}")
except (OSError, ValueError) as error:
    fail(str(error))
    reset = {}

# rule of the cut converging with Z_g 0, at SCR 3 and with margin at SCR 2
print("rule loop with the reset lag")
if "k_cut_lag" not in reset:
    fail("cc_coef_t has no field k_cut_lag")
else:
    lag = (reset["k_cut_lag"] & 0x3FFFF) / 2.0**17
    for scr in (tuning.CUT_SCR, tuning.CUT_SCR_MARGIN):
        _, result = tuning.cut_loop_point((scr, 0.0, lag))
        print(f"  SCR {scr:g}, Z_g 0, lag {lag:.6f}: largest mode radius {result.mode_radius:.4f}")
        if result.mode_radius >= 1.0 or (scr == tuning.CUT_SCR and result.mode_radius > tuning.CUT_MODE_MAX):
            fail(f"SCR {scr:g}: the rule does not converge with margin (radius {result.mode_radius:.4f})")

print(f"wall time {time.time() - started:.1f} s")
if failures:
    print(f"TEST FAILED ({failures} checks)")
    sys.exit(1)
print("TEST PASSED")
