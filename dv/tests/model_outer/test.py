#!/usr/bin/env python3
"""Outer loop of the integer model against its real-number equations

The hold against the cut of imb_cc, the delivered reactive current, the
import floor and the clamp skipped after a step of a reference are checked
against the equations of LawFloat below, which
extend OuterFloat of the model package. imb_cc is replaced by a stub that
reports a random cut and random filtered negative-sequence currents, held for
the whole tick.
"""
import math
import random
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from imb_model.ctrl import CtrlModel, TickInputs  # noqa: E402
from imb_model.outer import (COUNT_MAX, KI_ONE, KI_RIDE_SHIFT, NORMAL, RECOVERY,  # noqa: E402
                              SAG, TRIP, OuterFloat, OuterInputs, coef_value, q_value)
from imb_model.tables import TableError  # noqa: E402
from imb_model.ticklog import Tick  # noqa: E402

TICKS = 2400
CUT_TICKS = 2400
BANK_TICKS = 48
OSR = 256
NORM = (20 << 27) | (1 << 25) | OSR
BOUNDS = (5e-4, 2e-4, 2e-4, 2e-4)
PEAK_EXCESS = 1e-4
# a ramp direction closer to zero than this may round to either sign, and so
# may a step of a reference this close to REF_STEP
DIRECTION_TOL = 1e-4
STEP_TOL = 1e-4
FLOOR_WORD = 16
STEP_WORD = 17
SYNC_BANK = [0, 0x8000, 0, 0x8000, 0, 0x8000, 0xF146, 0xB5EB, 0xE6666, 0x11999A, 0x5A82,
             0x1999A, 0x141B3, 0x71C7, 0x16C1, 0x15555, 0x1999A, 40, 200]
CC_BANK = [0, 0xC000] * 6 + [0x4000, 0x100, 0x8F6, 0x2000, 0x8000, 0x180000, 0x200000, 0, 0,
                             0x4000, 0x100, 0, 0, 0x70F, 0x1F8F1, 0x2000]
MOD_BANK = [0, 0x8000, 0, 0x8000, 0x1279A, 0x4000]


def q_word(value):
    return round(value * (1 << 20)) & 0xFFFFFFFF


def coef_word(value, scale=1 << 14):
    return round(value * scale) & 0x3FFFF


def raw_word(value, full_scale):
    cube = OSR ** 3
    return round(max(-1.0, min(1.0, value / full_scale)) * cube) & 0xFFFFFFFF


def outer_bank(rng):
    """A bank inside the ranges of doc/regs_outer.rst, IMAX over its whole range."""
    return ([q_word(rng.uniform(1.6, 2.4)), coef_word(rng.uniform(0.5, 4.0)),
             coef_word(rng.uniform(0.0, 0.01), 1 << 20), q_word(rng.uniform(-1.5, 1.5)),
             coef_word(rng.uniform(0.0, 4.0)), q_word(rng.uniform(0.95, 1.05)),
             q_word(rng.uniform(0.0, 1.9))]
            + [q_word(rng.uniform(0.0, 1.0)) for _ in range(4)]
            + [coef_word(rng.uniform(-4.0, 4.0)) for _ in range(4)]
            + [coef_word(rng.uniform(-2.0, 2.0))])


def floor_word(rng):
    """I_FLOOR across its useful range, with 0, negative values and values above IMAX."""
    return q_word(rng.choice((0.0, 0.04, rng.uniform(-0.2, 0.0), rng.uniform(0.0, 0.6),
                              rng.uniform(1.0, 2.0))))


def step_word(rng):
    """REF_STEP at its reset value, 0, the largest word or a value up to 0.5 pu."""
    return rng.choice((0x0001_0000, 0x0001_0000, 0, 0x7FFF_FFFF, q_word(rng.uniform(0.0, 0.5))))


def outer_cfg(rng):
    enter = rng.uniform(0.8, 0.92)
    mode = (rng.random() < 0.5) << 1 | (rng.random() < 0.9) << 2
    return ([mode, q_word(enter), q_word(enter + rng.uniform(0.02, 0.08)), rng.randrange(0, 40)]
            + [q_word(rng.uniform(0.05, 0.8)) for _ in range(4)]
            + [rng.choice((0, rng.randrange(1, 400))) for _ in range(4)])


def frame(rng, tick, grid):
    """Raw words of a grid with the given positive and negative sequence."""
    theta = 50.0 * 62.5e-6 * tick
    raw = [0] * 12
    for phase in range(3):
        angle = 2 * math.pi * (theta - phase / 3)
        voltage = grid["v_pos"] * math.cos(angle) + grid["v_neg"] * math.cos(-angle + 1.0)
        current = 0.5 * math.cos(angle - 0.3)
        raw[phase] = raw_word(voltage, 2.0)
        raw[3 + phase] = raw_word(current, 3.0)
        raw[6 + phase] = raw_word(current + rng.uniform(-0.01, 0.01), 3.0)
    raw[9] = raw_word(grid["vp"], 2.0)
    raw[10] = raw_word(grid["vn"], 2.0)
    return raw


class LawFloat(OuterFloat):
    """OuterFloat with the hold against the cut, the delivered iq, the measured |I-| and the floor."""

    def supervise_held(self, inputs, held):
        """The supervisor of OuterFloat, whose ramp neither counts nor ends while held."""
        s = self.s
        cfg = inputs.cfg
        sup_en = (cfg[0] >> 2) & 1
        vm = inputs.vp_mag
        active = sup_en and inputs.run and s.state != TRIP
        runs_out = False
        for index in range(4):
            below = vm < q_value(cfg[4 + index])
            s.env_count[index] = min(s.env_count[index] + 1, COUNT_MAX) if active and below else 0
            allowed = cfg[8 + index] & 0xFFFF
            runs_out |= bool(active and allowed and s.env_count[index] >= allowed)
        enter, leave, ramp = q_value(cfg[1]), q_value(cfg[2]), cfg[3] & 0xFFFF
        if s.state == TRIP:
            following = TRIP if inputs.tripped else NORMAL
        elif not (sup_en and inputs.run):
            following = NORMAL
        elif runs_out:
            following = TRIP
        elif s.state == NORMAL and vm < enter:
            following = SAG
        elif s.state == SAG and vm > leave:
            following = RECOVERY
        elif s.state == RECOVERY and vm < enter:
            following = SAG
        elif s.state == RECOVERY and not held and s.ticks + 1 >= ramp:
            following = NORMAL
        else:
            following = s.state
        if following != s.state:
            s.ticks = 0
        elif not held:
            s.ticks = min(s.ticks + 1, COUNT_MAX)
        if following == TRIP:
            s.env_count = [0, 0, 0, 0]
        s.state = following
        if s.state == RECOVERY:
            return min(1.0, s.ticks / max(ramp, 1))
        return 0.0 if s.state == SAG else 1.0

    @staticmethod
    def normal(inputs):
        """Normal reactive reference from Q_REF or the droop."""
        bank = inputs.bank
        if (inputs.cfg[0] >> 1) & 1:
            return coef_value(bank[4]) * (inputs.vp_mag - q_value(bank[5]))
        return q_value(bank[3])

    def tick(self, inputs, cut, held=None, i_neg_meas=0.0, skip=None):
        """One outer tick with the cut (cut_d, cut_q, d_act, q_act) of imb_cc.

        held overrides the ramp hold where the direction is too close to 0 to
        decide, and skip the clamp skip where a step is too close to REF_STEP.
        Returns the references, |I-|, the delivered iq, id_max, the reactive
        sum, the |I-| of the limit and the largest step less REF_STEP.
        """
        s = self.s
        bank = inputs.bank
        cut_d, cut_q, d_act, q_act = cut
        vm = inputs.vp_mag

        # normal reference and the ramp direction ahead of the supervisor
        error = inputs.vp + inputs.vn - q_value(bank[0])
        iq_normal = self.normal(inputs)
        direction = iq_normal - s.iq_hold
        if held is None:
            held = s.state == RECOVERY and q_act and direction * cut_q < 0
        weight = self.supervise_held(inputs, held)

        # curve, ramp and negative sequence as in OuterFloat
        if s.state == SAG:
            s.iq_hold = sum(coef_value(bank[11 + i]) * max(0.0, q_value(bank[7 + i]) - vm)
                            for i in range(4))
        k_neg = coef_value(bank[15])
        iq_total = (1 - weight) * s.iq_hold + weight * iq_normal
        in_d = (1 - weight) * k_neg * inputs.vn_q
        in_q = -(1 - weight) * k_neg * inputs.vn_d
        in_mag = (1 - weight) * abs(k_neg) * inputs.vn_mag

        # reactive priority above the floor
        imax = q_value(bank[6])
        floor = min(max(q_value(bank[FLOOR_WORD]), 0.0), imax)
        room = imax - floor
        total = abs(iq_total) + in_mag
        scale = 1.0 if total <= room else room / total
        iq_p, id_n, iq_n, i_neg = (scale * value for value in (iq_total, in_d, in_q, in_mag))

        # active current left by the delivered reactive current, the measured |I-| counted in a sag
        i_neg_limit = max(i_neg, i_neg_meas) if s.state in (SAG, RECOVERY) else i_neg
        available = imax - i_neg_limit
        iq_del = iq_p + cut_q
        id_max = math.sqrt(max(0.0, available * available - iq_del * iq_del))
        id_max = max(id_max, min(floor, available))

        # clamp skipped in the tick in which iq+, |I-| or IMAX steps
        refs = (iq_p, i_neg, imax)
        largest = max(abs(new - old) for new, old in zip(refs, s.last_refs))
        margin = largest - q_value(bank[STEP_WORD])
        s.last_refs = refs
        if skip is None:
            skip = margin > 0.0

        # DC-link PI, an eighth of its step in SAG and RECOVERY, held against a cut of id+
        step = coef_value(bank[2], KI_ONE) * error
        if s.state in (SAG, RECOVERY):
            step /= 1 << KI_RIDE_SHIFT
        if inputs.run and s.state != TRIP:
            if not (d_act and step * cut_d < 0):
                s.integrator += step
            if not skip:
                s.integrator = min(id_max, max(-id_max, s.integrator))
        else:
            s.integrator = 0.0
        id_p = min(id_max, max(-id_max, coef_value(bank[1]) * error + s.integrator))
        return (id_p, iq_p, id_n, iq_n), i_neg, iq_del, id_max, total, i_neg_limit, margin


class LawCheck:
    """Replays every outer tick of the integer model through LawFloat.

    The float takes the integer state of the previous outer tick and the values
    the integer engine read, so each difference is the fixed-point error of
    one tick. Errors are taken relative to the reactive sum where it exceeds
    1 pu, and id+ is compared as its square, as OuterCheck does.
    """

    NAMES = ("id+ squared", "iq+", "id-", "iq-")
    D_MIN = 0.1

    def __init__(self):
        self.float = LawFloat()
        self.worst = [0.0, 0.0, 0.0, 0.0]
        self.excess = -math.inf
        self.worst_case = "none"
        self.ticks = 0
        self.holds = {"integrator": 0, "ramp": 0, "floor": 0, "measured": 0, "skip": 0}
        self.faults = []

    def __call__(self, tick, model, out, cut):
        if "outer" not in out.regs:
            return
        unit = model.outer
        reads = unit.reads
        inputs = OuterInputs(vp=q_value(reads[0]), vn=q_value(reads[1]),
                             vp_mag=q_value(reads["vm"]), vn_mag=q_value(reads[3]),
                             vn_d=q_value(reads[4]), vn_q=q_value(reads[5]), run=tick.run,
                             tripped=reads["tripped"], cfg=tick.outer_cfg,
                             bank=tick.banks["outer"])
        cut_real = (q_value(cut[0]), q_value(cut[1]), cut[2], cut[3])

        # take the integer decision where the ramp direction rounds to either sign
        held = bool(reads["ramp_hold"])
        direction = LawFloat.normal(inputs) - self.float.s.iq_hold
        float_held = bool(self.float.s.state == RECOVERY and cut[3] and direction * cut_real[1] < 0)
        if float_held != held and abs(direction) > DIRECTION_TOL:
            self.faults.append(f"tick {tick.number}: ramp hold {held} in the integer model, "
                               f"{float_held} in the equations")
        i_neg_meas = math.hypot(q_value(reads.get(7, 0)), q_value(reads.get(8, 0)))

        # take the integer decision where a step rounds to either side of REF_STEP
        skipped = bool(reads.get("skip", 0))
        state = (self.float.s.integrator, list(self.float.s.env_count), self.float.s.state,
                 self.float.s.ticks, self.float.s.iq_hold, self.float.s.last_refs)
        margin = self.float.tick(inputs, cut_real, held, i_neg_meas)[6]
        (self.float.s.integrator, self.float.s.env_count, self.float.s.state, self.float.s.ticks,
         self.float.s.iq_hold, self.float.s.last_refs) = state
        if (margin > 0.0) != skipped and abs(margin) > STEP_TOL:
            self.faults.append(f"tick {tick.number}: clamp skip {skipped} in the integer model, "
                               f"{margin > 0.0} in the equations")
        result = self.float.tick(inputs, cut_real, held, i_neg_meas, skipped)
        expected, i_neg, iq_del, id_max, total, i_neg_limit = result[:6]
        self.holds["skip"] += int(skipped)
        self.holds["measured"] += int(self.float.s.state in (SAG, RECOVERY)
                                      and i_neg_meas > i_neg)
        self.holds["ramp"] += int(held)
        self.holds["integrator"] += reads.get("int_hold", 0)
        self.holds["floor"] += int(id_max > 0 and id_max == min(
            max(q_value(tick.banks["outer"][FLOOR_WORD]), 0.0), q_value(tick.banks["outer"][6])))

        regs = out.regs["outer"]
        seen = [q_value(regs[3 + index]) for index in range(4)]
        if self.float.s.state != unit.state or self.float.s.ticks != unit.state_ticks:
            self.faults.append(f"tick {tick.number}: float supervisor {self.float.s.state}/"
                               f"{self.float.s.ticks}, integer {unit.state}/{unit.state_ticks}")

        # compare one tick of arithmetic, relative to the reactive sum when it exceeds 1 pu
        scale = max(1.0, total)
        errors = [abs(expected[0] ** 2 - seen[0] ** 2) / scale ** 2]
        errors += [abs(e - v) / scale for e, v in zip(expected[1:], seen[1:])]
        if errors[0] > self.worst[0]:
            self.worst_case = (f"tick {tick.number}: IMAX {q_value(tick.banks['outer'][6]):.4f}, "
                               f"|I-| {i_neg_limit:.4f}, iq_del {iq_del:.4f}, "
                               f"id+ {seen[0]:.4f} where the equations give {expected[0]:.4f}")
        self.worst = [max(w, e) for w, e in zip(self.worst, errors)]

        # check the peak current of doc/outer.rst where d is at least 0.1 pu
        imax = q_value(tick.banks["outer"][6])
        available = imax - i_neg_limit
        if available >= self.D_MIN:
            root = math.sqrt(max(0.0, available ** 2 - iq_del ** 2))
            floor = min(max(q_value(tick.banks["outer"][FLOOR_WORD]), 0.0), imax, available)
            iq = iq_del if root >= floor and abs(iq_del) <= available else seen[1]
            peak = math.hypot(seen[0], iq) + math.hypot(seen[2], seen[3])
            self.excess = max(self.excess, peak - imax)
        self.ticks += 1

        # continue from the integer state, so errors do not add up
        self.float.s.integrator = q_value(regs[1])
        self.float.s.iq_hold = q_value(regs[2])
        self.float.s.state = unit.state
        self.float.s.ticks = unit.state_ticks
        self.float.s.env_count = list(unit.env_count)
        self.float.s.last_refs = (q_value(regs[4]), q_value(regs[7]), imax)


def random_neg(rng):
    """id_n_filt and iq_n_filt of a stub imb_cc, zero in a third of the outer ticks."""
    if rng.random() < 0.3:
        return (0, 0)
    size = rng.uniform(0.0, 0.5)
    angle = rng.uniform(-math.pi, math.pi)
    return (q_word(size * math.cos(angle)), q_word(size * math.sin(angle)))


def random_cut(rng):
    """cut_d, cut_q, cut_d_act, cut_q_act, cut_ilim and cut_valid of a stub imb_cc."""
    if rng.random() < 0.3:
        return (0, 0, 0, 0, 0, 1)
    cut_d = q_word(rng.uniform(-0.6, 0.6)) if rng.random() < 0.7 else 0
    cut_q = q_word(rng.uniform(-0.6, 0.6)) if rng.random() < 0.7 else 0
    return (cut_d, cut_q, int(cut_d != 0), int(cut_q != 0), int(rng.random() < 0.2), 1)


started = time.time()
try:
    model = CtrlModel()
except (TableError, OSError) as error:
    print(f"model cannot be built: {error}")
    print("TEST FAILED")
    sys.exit(1)

# run random outer ticks with the integer model and check each against the float
def run(name, ticks, seed, with_cut):
    """One run with a new outer bank and grid every BANK_TICKS ticks, checked tick by tick."""
    print(f"{name}: {ticks} ticks, a new outer bank and grid every {BANK_TICKS} ticks")
    rng = random.Random(seed)
    check = LawCheck()
    grid = {"v_pos": 1.0, "v_neg": 0.0, "vp": 1.05, "vn": 1.05}
    banks = {"sync": SYNC_BANK, "cc": CC_BANK, "mod": MOD_BANK,
             "outer": outer_bank(rng) + [0, 0x0001_0000]}
    cfg = outer_cfg(rng)
    cut = (0, 0, 0, 0, 0, 1)
    neg_rng = random.Random(seed + 100)
    neg = (0, 0)
    model.reset()
    model.cc.cut_exports = lambda: cut
    model.cc.neg_filtered = lambda: neg
    for tick in range(ticks):
        if tick % BANK_TICKS == 0 and tick >= 400:
            banks = dict(banks, outer=outer_bank(rng) + [floor_word(rng), step_word(rng)])
            cfg = outer_cfg(rng)
            grid = {"v_pos": rng.uniform(0.1, 1.1), "v_neg": rng.uniform(0.0, 0.4),
                    "vp": rng.uniform(0.6, 1.4), "vn": rng.uniform(0.6, 1.4)}
        if with_cut and tick % 4 == 1:
            cut = random_cut(rng)
        if tick % 4 == 1:
            neg = random_neg(neg_rng)
        inputs = TickInputs(raw=frame(rng, tick, grid), norm=NORM, run=int(tick >= 4),
                            outer_phase=(tick + 1) % 4, t_half=5000, banks=banks, outer_cfg=cfg)
        out = model.run_tick(inputs)
        check(Tick(tick, inputs.run, inputs.outer_phase, 0, banks=banks, outer_cfg=cfg), model, out,
              cut)
        if tick % 600 == 0:
            print(f"  tick {tick}: supervisor state {model.outer.state}")

    failures = 0
    print(f"{name}: outer references against the real-number model over {check.ticks} outer ticks:")
    for label, error, limit in zip(check.NAMES, check.worst, BOUNDS):
        print(f"  {label:12s} largest difference {error:.2e} (bound {limit:g})")
        if error > limit:
            failures += 1
    print(f"  peak current above IMAX with d >= 0.1 pu: at most {check.excess:.2e} pu "
          f"(bound {PEAK_EXCESS:g})")
    if check.excess > PEAK_EXCESS:
        failures += 1
    print(f"  outer ticks with the integrator held {check.holds['integrator']}, the ramp held "
          f"{check.holds['ramp']}, id_max at the floor {check.holds['floor']}, the measured |I-| "
          f"above the reference in a sag {check.holds['measured']}, the clamp skipped "
          f"{check.holds['skip']}")
    if not check.holds["skip"] or check.holds["skip"] == check.ticks:
        print("  the clamp was skipped in no outer tick or in every one")
        failures += 1
    if not check.holds["measured"]:
        print("  the measured |I-| never set the limit in SAG or RECOVERY")
        failures += 1
    if with_cut and not (check.holds["integrator"] and check.holds["ramp"]):
        print("  the cut never held the integrator and the ramp")
        failures += 1
    print(f"  largest id+ difference in {check.worst_case}")
    for fault in check.faults[:10]:
        print(f"  {fault}")
    return failures + len(check.faults)


def droop_steps():
    """Largest change of iq+ between outer ticks in the droop case of the whole-law float model.

    The case steps the grid to 1.05 and 0.95 pu at SCR 6 with the reset bank,
    so iq+ moves in every outer tick while the supervisor stays in NORMAL.
    """
    from imb_model import ride, ride_cases

    seen = []

    class Recorded(ride.OuterFloat):
        def tick(self, inputs):
            result = super().tick(inputs)
            seen.append((result[0][1], self.s.state, self.skipped))
            return result

    ride.OuterFloat = Recorded
    bank = ride.reset_bank()
    result = ride_cases.droop(bank)
    steps = [abs(b[0] - a[0]) for a, b in zip(seen, seen[1:]) if b[1] == NORMAL]
    step = q_value(bank.outer_bank[STEP_WORD])
    skips = sum(skipped for _, _, skipped in seen[1:])
    print(f"droop case of the floating-point model: {len(seen)} outer ticks, largest change of "
          f"iq+ between them {max(steps):.4f} pu against a reset REF_STEP of {step:.4f} pu, "
          f"clamp skipped in {skips} after the first")
    failures = 0
    if not result.passed:
        print(f"  the droop case fails: {result.failed()}")
        failures += 1
    if 2 * max(steps) > step:
        print("  the droop moves iq+ by more than half the reset REF_STEP")
        failures += 1
    if skips:
        print("  the droop skipped the clamp")
        failures += 1
    return failures


failures = run("no cut", TICKS, 5, False)
failures += run("random cut", CUT_TICKS, 6, True)
failures += droop_steps()
print(f"wall time {time.time() - started:.1f} s")
if failures:
    print(f"TEST FAILED ({failures} checks)")
    sys.exit(1)
print("TEST PASSED")
