#!/usr/bin/env python3
"""Z_g committed alone in an infeasible hold: settling on the new current of the rule and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import cut_check  # noqa: E402
import ride_check  # noqa: E402

# Z_g is 0 for the first 80 hold ticks and the plant's for the 120 after
COMMIT_TICK = 80
AFTER_TICKS = 120
SETTLE = 80
TOLERANCE = 0.05


def rule_check(build):
    data, reg, judge, plant, v_base = ride_check.setup_rule(build)
    hold = cut_check.expect_ticks(judge, data, "hold", COMMIT_TICK)
    after = cut_check.expect_ticks(judge, data, "after", AFTER_TICKS)
    if hold is None or after is None:
        return 1
    z_before = cut_check.grid_impedance(data, plant, "hold", 0.0, judge)
    z_after = cut_check.grid_impedance(data, plant, "commit", 1.0, judge)

    # where the current stood at the commit, against the rule of Z_g = 0
    old, _ = cut_check.fixed_point(plant, complex(hold[0][ride_check.C_ID_REF], hold[0][ride_check.C_IQ_REF]),
                                   hold[-1][ride_check.C_LINK], reg, v_base, z_before, "before the commit")
    worst, _ = cut_check.largest_distance(hold, old, COMMIT_TICK - 10, COMMIT_TICK - 1)
    judge.figure("before_commit_rule_error_pu", worst, TOLERANCE, required=False)

    cut_check.judge_hold(judge, after, reg, v_base, plant, z_after, SETTLE, AFTER_TICKS - 1, TOLERANCE, "after",
                         data["C"].get("before", []) + hold)
    return judge.status


sys.exit(ride_check.main(sys.argv[1], ["cut_invalid_ticks", "cut_ticks", "backstop_ticks", "trip", "loss_of_sync"],
                         extra=rule_check))
