#!/usr/bin/env python3
"""Infeasible export reference held with Z_g of the grid: distance from the current of the rule and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import cut_check  # noqa: E402
import ride_check  # noqa: E402

HOLD_TICKS = 200
SCALE = 1.0

# The plant can be within 0.05 pu of the rule only from hold tick 11
# (python3 -m imb_model.reach --earliest, 0.070 pu at best from tick 10), and
# the lag of the reference in use comes on top, so the hold is judged from
# tick 80 with the drift taken between ticks 80-89 and 190-199.
FIRST = 80
LATE = 190
TOLERANCE = 0.05
DRIFT = 0.02


def rule_check(build):
    data, reg, judge, plant, v_base = ride_check.setup_rule(build)
    hold = cut_check.expect_ticks(judge, data, "hold", HOLD_TICKS)
    if hold is None:
        return 1
    z_g = cut_check.grid_impedance(data, plant, "hold", SCALE, judge)

    before, _, _ = ride_check.follow_rule(data["C"].get("before", []), reg, v_base, 0, z_g)
    judge.figure("before_rule_error_pu", before, TOLERANCE, required=False)
    cut_check.judge_hold(judge, hold, reg, v_base, plant, z_g, FIRST, HOLD_TICKS - 1, TOLERANCE, "hold",
                         data["C"].get("before", []))
    judge.figure("hold_drift_pu", cut_check.drift(hold, FIRST, LATE), DRIFT)
    return judge.status


sys.exit(ride_check.main(sys.argv[1], ["cut_invalid_ticks", "cut_ticks", "backstop_ticks", "trip", "loss_of_sync"],
                         extra=rule_check))
