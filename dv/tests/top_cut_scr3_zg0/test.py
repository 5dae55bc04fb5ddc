#!/usr/bin/env python3
"""Infeasible export reference held at SCR 3 with Z_g left at 0: fixed point of the rule on the filter voltage, drift and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import cut_check  # noqa: E402
import ride_check  # noqa: E402

HOLD_TICKS = 960
SCALE = 0.0
FIRST = 80
TOLERANCE = 0.1
DRIFT = 0.02

# drift over the last 50 ticks, between the means of their first and last 10
EARLY = HOLD_TICKS - 50
LATE = HOLD_TICKS - 10


def rule_check(build):
    data, reg, judge, plant, v_base = ride_check.setup_rule(build)
    hold = cut_check.expect_ticks(judge, data, "hold", HOLD_TICKS)
    if hold is None:
        return 1
    z_g = cut_check.grid_impedance(data, plant, "hold", SCALE, judge)
    cut_check.judge_hold(judge, hold, reg, v_base, plant, z_g, FIRST, HOLD_TICKS - 1, TOLERANCE, "hold",
                         data["C"].get("before", []))
    judge.figure("hold_drift_pu", cut_check.drift(hold, EARLY, LATE), DRIFT)
    return judge.status


sys.exit(ride_check.main(sys.argv[1], ["peak_late_pu", "cut_invalid_ticks", "cut_ticks", "backstop_ticks", "trip",
                                       "loss_of_sync"], extra=rule_check))
