#!/usr/bin/env python3
"""Windup at the limit: holds and releases against the reference or the rule, and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

SAMPLES = 8
REACH_TICKS = 40
REACH_SHARE = 0.2
TRACK_PU = 0.05
OVERSHOOT = 0.05
LEAST_STEP = 0.1

# columns of a W record after the phase
W_SAMPLE, W_ID, W_IQ, W_VC, W_LINK, W_LIMIT = range(6)


def judge_release(phase, data, reg, plant, v_base, judge, step_required):
    samples = data["W"].get(phase, [])
    if phase not in data["S"] or phase not in data["E"] or len(samples) != 120 * SAMPLES:
        judge.fail(f"{phase}: {len(samples)} samples in cut.txt, expected {120 * SAMPLES} with start and end")
        return
    id_start, iq_start, id_ref, iq_ref = data["S"][phase]
    start, reference = complex(id_start, iq_start), complex(id_ref, iq_ref)

    # decide from the plant whether the reference can be carried
    link = samples[-1][W_LINK]
    steady, cut, ilim, vc, v_conv, vlim = plant.steady(reference, link, reg, v_base)
    feasible = not cut and not ilim
    print(f"{phase}: reference {reference:.3f} pu on {link:.1f} V (VLIM {vlim:.4f} pu) is "
          f"{'feasible' if feasible else 'beyond the link'} by the rule: steady state {steady:.4f} pu, "
          f"|vc| {vc:.4f} pu, converter voltage {v_conv:.4f} pu")

    # follow the reference, or the rule current of each sample
    targets = []
    for sample in samples:
        if feasible:
            targets.append(reference)
        else:
            sample_vlim = reg["K_LIM"] * sample[W_LINK] / v_base
            targets.append(ride_check.rule_current(sample[W_VC], reference, sample_vlim, reg)[0])
    final = sum(targets[-20 * SAMPLES:]) / (20 * SAMPLES)
    step = final - start
    size = abs(step)
    bound = max(REACH_SHARE * size, TRACK_PU)
    reach, peak = -1, 0.0
    for sample, target in zip(samples, targets):
        current = complex(sample[W_ID], sample[W_IQ])
        if size > 0.0:
            peak = max(peak, ((current - start) * step.conjugate()).real / size ** 2)
        # Round up to whole ticks, because sample k is taken (k + 1) / 8 of a
        # tick after the release.
        if reach < 0 and abs(current - target) <= bound:
            reach = int(sample[W_SAMPLE]) // SAMPLES + 1
    tail = [complex(s[W_ID], s[W_IQ]) for s in samples[-20 * SAMPLES:]]
    mean = sum(tail) / len(tail)
    print(f"{phase}: from {start:.4f} to {final:.4f} pu, step {size:.4f} pu, within {bound:.4f} pu "
          f"{'after %d ticks' % reach if reach >= 0 else 'never'}, peak progress {100 * peak:.2f} %, "
          f"mean of the last 20 ticks {mean:.4f} pu")
    judge.figure(f"{phase}_step_pu", size, LEAST_STEP, "min", required=step_required)
    judge.figure(f"{phase}_reach_tick", reach if reach >= 0 else 120.0, REACH_TICKS)
    judge.figure(f"{phase}_overshoot", peak - 1.0, OVERSHOOT, required=size >= LEAST_STEP)
    judge.figure(f"{phase}_limit_at_end", data["E"][phase], 0.0)


def rule_check(build):
    data, reg, judge, plant, v_base = ride_check.setup_rule(build)
    for phase in ("hold1", "hold2"):
        records = data["C"].get(phase, [])
        if not records:
            judge.fail(f"no {phase} ticks in cut.txt")
            continue
        # take the cut share over every hold tick, the distance from tick 10
        _, _, share = ride_check.follow_rule(records, reg, v_base, 0)
        worst, _, _ = ride_check.follow_rule(records, reg, v_base, 10)
        judge.figure(f"{phase}_rule_cut_share", share, 0.9, "min")
        judge.figure(f"{phase}_rule_error_pu", worst, TRACK_PU, required=False)
    judge_release("release1", data, reg, plant, v_base, judge, True)
    judge_release("release2", data, reg, plant, v_base, judge, False)
    return judge.status


sys.exit(ride_check.main(sys.argv[1], ["hold1_limit_share", "hold2_limit_share", "limit_ticks",
                                       "release2_peak_from_40ms_pu"], extra=rule_check))
