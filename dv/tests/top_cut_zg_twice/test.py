#!/usr/bin/env python3
"""Infeasible export reference held with Z_g at twice the grid's: distance from the current of the rule and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import cut_check  # noqa: E402
import ride_check  # noqa: E402

HOLD_TICKS = 200
SCALE = 2.0
FIRST = 80
TOLERANCE = 0.05


def rule_check(build):
    data, reg, judge, plant, v_base = ride_check.setup_rule(build)
    hold = cut_check.expect_ticks(judge, data, "hold", HOLD_TICKS)
    if hold is None:
        return 1
    z_g = cut_check.grid_impedance(data, plant, "hold", SCALE, judge)
    cut_check.judge_hold(judge, hold, reg, v_base, plant, z_g, FIRST, HOLD_TICKS - 1, TOLERANCE, "hold",
                         data["C"].get("before", []))
    return judge.status


sys.exit(ride_check.main(sys.argv[1], ["cut_invalid_ticks", "cut_ticks", "backstop_ticks", "trip", "loss_of_sync"],
                         extra=rule_check))
