#!/usr/bin/env python3
"""Export under the cut in an unbalanced sag: 100 Hz part of the reference in use, and model comparison"""
import cmath
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

TICKS_PER_PERIOD = 160
PERIODS = 10
BOUND_100HZ_PU = 0.02
CUT_SHARE = 0.9

# columns of a U record after the phase
U_TICK, U_TIME, U_ID_REF, U_IQ_REF, U_CUT_D, U_CUT_Q, U_VALID, U_CUT, U_ILIM, U_STATE, U_LINK, U_PCC = range(12)


def read_use(build, phase):
    paths = sorted(build.glob("run*/limit.txt"))
    if not paths:
        raise ValueError(f"no limit.txt in {build}")
    records = []
    for path in paths:
        for line in path.read_text().splitlines():
            parts = line.split()
            if not parts or parts[0] == "#":
                continue
            if parts[0] != "U" or len(parts) != 14:
                raise ValueError(f"{path}: unparsed line '{line}'")
            try:
                values = [float(value) for value in parts[2:]]
            except ValueError:
                raise ValueError(f"{path}: unparsed line '{line}'") from None
            if parts[1] == phase:
                records.append(values)
    return records


def part_100hz(values):
    """Complex amplitude of the 100 Hz part of a tick series of whole periods"""
    total = 0j
    for n, value in enumerate(values):
        total += value * cmath.exp(-2j * math.pi * n / TICKS_PER_PERIOD)
    return 2.0 * total / len(values)


def vector_100hz(d_values, q_values):
    """Largest length over a period of the 100 Hz part of a (d, q) vector"""
    xd, xq = part_100hz(d_values), part_100hz(q_values)
    # the vector is cos(wt) (xd.re, xq.re) - sin(wt) (xd.im, xq.im)
    a = xd.real ** 2 + xq.real ** 2
    b = xd.imag ** 2 + xq.imag ** 2
    c = -(xd.real * xd.imag + xq.real * xq.imag)
    return math.sqrt((a + b) / 2.0 + math.sqrt(((a - b) / 2.0) ** 2 + c ** 2)), xd, xq


def spectrum_check(build):
    judge = ride_check.Judge()
    records = read_use(build, "sag")
    expected = PERIODS * TICKS_PER_PERIOD
    ticks = [int(r[U_TICK]) for r in records]
    if ticks != list(range(expected)):
        judge.fail(f"{len(records)} U records of the sag, expected ticks 0 to {expected - 1} in order")
        return judge.status
    print(f"{len(records)} ticks from {records[0][U_TIME]:.5f} s, {PERIODS} periods of 100 Hz")

    # form the reference in use and take the 100 Hz part of each series
    use_d = [r[U_ID_REF] + r[U_CUT_D] for r in records]
    use_q = [r[U_IQ_REF] + r[U_CUT_Q] for r in records]
    use, use_xd, use_xq = vector_100hz(use_d, use_q)
    ref, _, _ = vector_100hz([r[U_ID_REF] for r in records], [r[U_IQ_REF] for r in records])
    cut, _, _ = vector_100hz([r[U_CUT_D] for r in records], [r[U_CUT_Q] for r in records])
    links = [r[U_LINK] for r in records]
    ripple = abs(part_100hz(links)) / (sum(links) / len(links))
    cut_share = sum(1 for r in records if r[U_CUT]) / len(records)
    ilim = sum(1 for r in records if r[U_ILIM])
    print(f"reference in use: mean {sum(use_d) / len(use_d):.4f} {sum(use_q) / len(use_q):+.4f}j pu, "
          f"100 Hz amplitude d {abs(use_xd):.4f} q {abs(use_xq):.4f} pu")
    print(f"100 Hz part: reference in use {use:.4f} pu, references of imb_outer {ref:.4f} pu, cut {cut:.4f} pu")
    print(f"link: mean {sum(links) / len(links):.1f} V, 100 Hz ripple {100.0 * ripple:.2f} % of the mean")
    print(f"cut flag in {cut_share * len(records):.0f} ticks, current limit won in {ilim}")
    judge.figure("use_100hz_pu", use, BOUND_100HZ_PU)
    judge.figure("cut_share", cut_share, CUT_SHARE, "min")
    judge.figure("ref_100hz_pu", ref, BOUND_100HZ_PU, required=False)
    judge.figure("link_ripple", ripple, 1.0, required=False)
    return judge.status


sys.exit(ride_check.main(sys.argv[1], ["cut_invalid_ticks", "sag_entered", "trip", "loss_of_sync"],
                         extra=spectrum_check))
