"""Outer loop and ride-through supervisor in real numbers"""
import math
from dataclasses import dataclass, field

from .pkg import schedule_constant

Q_ONE = float(1 << 20)
COEF_ONE = float(1 << 14)
KI_ONE = float(1 << 20)
COUNT_MAX = 0xFFFF
NORMAL, SAG, RECOVERY, TRIP = range(4)
REF_STEP_WORD = 17
REF_STEP_RESET = 0x0001_0000
KI_RIDE_SHIFT = schedule_constant("OUTER_KI_RIDE_SHIFT")


def q_value(word):
    """Q12.20 word to a real number."""
    word &= 0xFFFFFFFF
    return (word - (1 << 32) if word >> 31 else word) / Q_ONE


def coef_value(word, scale=COEF_ONE):
    """Bits 17:0 of a bank word as a signed number over its scale."""
    word &= 0x3FFFF
    return (word - (1 << 18) if word >> 17 else word) / scale


@dataclass
class OuterInputs:
    """What one outer tick reads, in per unit."""

    vp: float
    vn: float
    vp_mag: float
    vn_mag: float
    vn_d: float
    vn_q: float
    run: int
    tripped: int
    cfg: list
    bank: list
    cut_d: float = 0.0
    cut_q: float = 0.0
    i_floor: float = 0.0
    i_neg_meas: float = 0.0


@dataclass
class OuterState:
    state: int = NORMAL
    ticks: int = 0
    env_count: list = field(default_factory=lambda: [0, 0, 0, 0])
    integrator: float = 0.0
    iq_hold: float = 0.0
    last_refs: tuple = (0.0, 0.0, 0.0)


class OuterFloat:
    """The controller and supervisor of imb_outer from their equations, with no rounding."""

    def __init__(self):
        self.s = OuterState()
        self.total = 0.0
        self.delivered = 0.0
        self.floor_sets = False
        self.skipped = False
        self.step_margin = 0.0
        self.i_neg_limit = 0.0

    def supervise(self, inputs, hold_ramp=False):
        s = self.s
        cfg = inputs.cfg
        mode = cfg[0]
        sup_en = (mode >> 2) & 1
        vm = inputs.vp_mag
        active = sup_en and inputs.run and s.state != TRIP

        # count the time below every breakpoint of the envelope
        runs_out = False
        for index in range(4):
            below = vm < q_value(cfg[4 + index])
            s.env_count[index] = min(s.env_count[index] + 1, COUNT_MAX) if active and below else 0
            allowed = cfg[8 + index] & 0xFFFF
            runs_out |= bool(active and allowed and s.env_count[index] >= allowed)

        # take the first transition that applies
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
        elif s.state == RECOVERY and s.ticks + 1 >= ramp and not hold_ramp:
            following = NORMAL
        else:
            following = s.state

        # count the ticks of the state, the ramp held against a cut
        if following != s.state:
            s.ticks = 0
        elif not (s.state == RECOVERY and hold_ramp):
            s.ticks = min(s.ticks + 1, COUNT_MAX)
        if following == TRIP:
            s.env_count = [0, 0, 0, 0]
        s.state = following
        if s.state == RECOVERY:
            return min(1.0, s.ticks / max(ramp, 1))
        return 0.0 if s.state == SAG else 1.0

    def tick(self, inputs):
        """One outer tick. Returns (id+, iq+, id-, iq-) and |I-|."""
        s = self.s
        bank = inputs.bank
        droop = (inputs.cfg[0] >> 1) & 1
        vm = inputs.vp_mag

        # link error and normal reactive reference
        error = inputs.vp + inputs.vn - q_value(bank[0])
        if droop:
            iq_normal = coef_value(bank[4]) * (vm - q_value(bank[5]))
        else:
            iq_normal = q_value(bank[3])

        # hold the ramp where it would move iq+ further into a cut
        weight = self.supervise(inputs, (iq_normal - s.iq_hold) * inputs.cut_q < 0.0)

        # curve of four hinges, held outside SAG
        if s.state == SAG:
            s.iq_hold = sum(coef_value(bank[11 + i]) * max(0.0, q_value(bank[7 + i]) - vm)
                            for i in range(4))

        # ramp between the sag and the normal references, I- lagging V- by 90 degrees
        k_neg = coef_value(bank[15])
        iq_total = (1 - weight) * s.iq_hold + weight * iq_normal
        in_d = (1 - weight) * k_neg * inputs.vn_q
        in_q = -(1 - weight) * k_neg * inputs.vn_d
        in_mag = (1 - weight) * abs(k_neg) * inputs.vn_mag

        # reactive priority under IMAX less the import floor
        imax = q_value(bank[6])
        floor = min(max(inputs.i_floor, 0.0), imax)
        room = imax - floor
        total = abs(iq_total) + in_mag
        scale = 1.0 if total <= room else room / total
        iq_p, id_n, iq_n, i_neg = (scale * value for value in (iq_total, in_d, in_q, in_mag))

        # count the measured |I-| in SAG and RECOVERY
        # The negative integrators of imb_cc leave some |I-| flowing while its reference is
        # zero (K_NEG 0). In NORMAL it is left out, because there it fails the night run at the
        # import floor.
        i_neg_limit = i_neg
        if s.state in (SAG, RECOVERY):
            i_neg_limit = max(i_neg, inputs.i_neg_meas)

        # take the active remainder from the delivered iq+, never below the floor
        self.i_neg_limit = i_neg_limit
        available = imax - i_neg_limit
        delivered = iq_p + inputs.cut_q
        root = math.sqrt(max(0.0, available * available - delivered * delivered))
        id_max = max(root, min(floor, available))
        self.total, self.delivered, self.floor_sets = total, delivered, root < floor

        # skip the integrator clamp where iq+, |I-| or IMAX steps
        # The cut of this tick belongs to the references of the last outer tick, so a
        # remainder taken from a reference that stepped past it would throw away export.
        step_limit = q_value(bank[REF_STEP_WORD] if len(bank) > REF_STEP_WORD else REF_STEP_RESET)
        refs = (iq_p, i_neg, imax)
        self.step_margin = max(abs(new - old) for new, old in zip(refs, s.last_refs)) - step_limit
        self.skipped = self.step_margin > 0.0
        s.last_refs = refs

        # DC-link PI held at zero while stopped or in TRIP, and against a cut
        # The integral gain is divided by eight in SAG and RECOVERY, where the sag and its
        # return move the link by hundreds of volts that the full gain would wind up on.
        if inputs.run and s.state != TRIP:
            step = coef_value(bank[2], KI_ONE) * error
            if s.state in (SAG, RECOVERY):
                step /= 1 << KI_RIDE_SHIFT
            if step * inputs.cut_d < 0.0:
                step = 0.0
            s.integrator += step
            if not self.skipped:
                s.integrator = min(id_max, max(-id_max, s.integrator))
        else:
            s.integrator = 0.0
        id_p = min(id_max, max(-id_max, coef_value(bank[1]) * error + s.integrator))
        return (id_p, iq_p, id_n, iq_n), i_neg


class OuterCheck:
    """Replays every outer tick of the integer model through OuterFloat.

    The float takes the integer state of the previous outer tick and the
    values the integer engine read, so each difference is the fixed-point
    error of one tick. The scale k has 16 fractional bits, so the errors are
    taken relative to the sum s = |iq_t| + in_mag wherever s exceeds 1 pu.
    id+ is compared as its square, because near the limit the root turns a
    rounding of the radicand into a large step of id+. The peak current of
    the references, with iq+ plus the cut of the tick, is checked against
    IMAX wherever the available current d is at least 0.1 pu and the root,
    not the import floor, sets id_max. A different supervisor decision is a
    fault.

    The cut, the filtered i-dq of imb_cc and the floor are taken from the
    integer model where it records them (reads 6 to 8 and "cut_d", bank word
    16) and are zero otherwise. A different decision to skip the integrator
    clamp is a fault unless the largest step lies within STEP_TOL of
    REF_STEP, where rounding decides it.
    """

    NAMES = ("id+ squared", "iq+", "id-", "iq-")
    D_MIN = 0.1
    STEP_TOL = 1e-4

    def __init__(self):
        self.float = OuterFloat()
        self.worst = [0.0, 0.0, 0.0, 0.0]
        self.excess = -math.inf
        self.worst_case = "none"
        self.ticks = 0
        self.faults = []

    def new_run(self):
        self.float = OuterFloat()

    def __call__(self, tick, model, out):
        if "outer" not in out.regs:
            return
        unit = model.outer
        reads = unit.reads
        bank = tick.banks["outer"]
        cut_q = q_value(reads[6]) if 6 in reads else 0.0
        inputs = OuterInputs(vp=q_value(reads[0]), vn=q_value(reads[1]),
                             vp_mag=q_value(reads["vm"]), vn_mag=q_value(reads[3]),
                             vn_d=q_value(reads[4]), vn_q=q_value(reads[5]), run=tick.run,
                             tripped=reads["tripped"], cfg=tick.outer_cfg, bank=bank,
                             cut_d=q_value(reads.get("cut_d", 0)), cut_q=cut_q,
                             i_floor=q_value(bank[16]) if len(bank) > 16 else 0.0,
                             i_neg_meas=math.hypot(q_value(reads.get(7, 0)),
                                                   q_value(reads.get(8, 0))))
        expected, _ = self.float.tick(inputs)
        regs = out.regs["outer"]
        seen = [q_value(regs[3 + index]) for index in range(4)]
        if self.float.s.state != unit.state or self.float.s.ticks != unit.state_ticks:
            self.faults.append(f"tick {tick.number}: float supervisor {self.float.s.state}/"
                               f"{self.float.s.ticks}, integer {unit.state}/{unit.state_ticks}")
        skipped = bool(reads.get("skip", 0))
        if self.float.skipped != skipped and abs(self.float.step_margin) > self.STEP_TOL:
            self.faults.append(f"tick {tick.number}: clamp skip {skipped} in the integer model, "
                               f"{self.float.skipped} in the equations")

        # compare one tick of arithmetic, relative to the sum s when it exceeds 1 pu
        scale = max(1.0, self.float.total)
        errors = [abs(expected[0] ** 2 - seen[0] ** 2) / scale ** 2]
        errors += [abs(e - v) / scale for e, v in zip(expected[1:], seen[1:])]
        if errors[0] > self.worst[0]:
            self.worst_case = (f"tick {tick.number}: IMAX {q_value(tick.banks['outer'][6]):.4f}, "
                               f"|I-| {self.float.i_neg_limit:.4f}, iq+ {seen[1]:.4f}, "
                               f"id+ {seen[0]:.4f} where the equations give {expected[0]:.4f}")
        self.worst = [max(w, e) for w, e in zip(self.worst, errors)]

        # check the peak current where the page bounds it
        imax = q_value(tick.banks["outer"][6])
        if imax - self.float.i_neg_limit >= self.D_MIN and not self.float.floor_sets:
            peak = math.hypot(seen[0], seen[1] + cut_q) + math.hypot(seen[2], seen[3])
            self.excess = max(self.excess, peak - imax)
        self.ticks += 1

        # continue from the integer state, so errors do not add up
        self.float.s.integrator = q_value(regs[1])
        self.float.s.iq_hold = q_value(regs[2])
        self.float.s.state = unit.state
        self.float.s.ticks = unit.state_ticks
        self.float.s.env_count = list(unit.env_count)
        self.float.s.last_refs = (q_value(regs[4]), q_value(regs[7]), imax)
