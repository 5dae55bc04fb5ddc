#!/usr/bin/env python3
"""Export at a grid of 1.1 pu on a lowered link with Z_g of the grid: export against the current of the rule and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import cut_check  # noqa: E402
import ride_check  # noqa: E402

HOLD_TICKS = 200
SCALE = 1.0

# judged from hold tick 80 for the reason given in top_cut_hold
FIRST = 80
LATE = 190
TOLERANCE = 0.05
DRIFT = 0.02


def rule_check(build):
    data, reg, judge, plant, v_base = ride_check.setup_rule(build)
    hold = cut_check.expect_ticks(judge, data, "hold", HOLD_TICKS)
    ramp = data["C"].get("ramp", [])
    if hold is None or not ramp:
        judge.fail(f"{len(ramp)} ramp ticks in cut.txt")
        return 1
    z_g = cut_check.grid_impedance(data, plant, "hold", SCALE, judge)

    # where the rule and imb_cc start to cut on the way down
    rule_link = next((r[ride_check.C_LINK] for r in ramp if ride_check.tick_rule(r, reg, v_base, z_g)[1]), None)
    flag_link = next((r[ride_check.C_LINK] for r in ramp if r[ride_check.C_CUT_D] or r[ride_check.C_CUT_Q]), None)
    print(f"on the ramp the rule cuts from a link of {rule_link} V, imb_cc flags a cut from {flag_link} V")

    target = cut_check.judge_hold(judge, hold, reg, v_base, plant, z_g, FIRST, HOLD_TICKS - 1, TOLERANCE, "hold",
                                  data["C"].get("before", []) + ramp)
    export = max(abs(r[ride_check.C_ID] - target.real) for r in hold[FIRST:])
    judge.figure("export_error_pu", export, TOLERANCE)
    judge.figure("hold_drift_pu", cut_check.drift(hold, FIRST, LATE), DRIFT)
    return judge.status


sys.exit(ride_check.main(sys.argv[1], ["cut_invalid_ticks", "backstop_ticks", "trip", "loss_of_sync"],
                         extra=rule_check))
