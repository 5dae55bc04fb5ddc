"""Bit-exact model of one control tick"""
import math
from dataclasses import dataclass, field

from . import pkg, tables, tickplan
from .cordic_port import OWN_MOD, OWN_SYNC, CordicPort
from .engine import Engine, sat, to_signed, to_unsigned

N_CH = 12
RAW_W = 26
TRIG_ONE = 1 << 16
Q_ONE = 1 << 20


@dataclass
class TickInputs:
    raw: list
    norm: int
    run: int
    outer_phase: int
    t_half: int
    banks: dict
    tripped: int = 0
    outer_cfg: list = None
    tripped_changes: list = field(default_factory=list)
    apex_mode: int = None


@dataclass
class TickOutputs:
    regs: dict = field(default_factory=dict)
    flags: dict = field(default_factory=dict)
    shadow: tuple = None
    sync_flags: int = None
    outer_exp: tuple = None
    supervisor: tuple = None


def outer_mode(cfg):
    """OUTER_MODE word of the configuration region, 0 when none is given."""
    return cfg[0] if cfg else 0


def apex_mode(inputs):
    """OUTER_MODE as imb_cc latched it at the apex, or at F for a log without it."""
    if inputs.apex_mode is not None:
        return inputs.apex_mode
    return outer_mode(inputs.outer_cfg)


def norm_fields(norm):
    """Split the normalisation word into (shift, mant, osr)."""
    return (norm >> 27) & 0x1F, (norm >> 9) & 0x3FFFF, norm & 0x1FF


class Unit:
    """One engine unit with its side logic. Subclasses fill in the engine inputs."""

    name = "unit"
    carried = ()

    def __init__(self, ctrl, table, reg_reset, exact=False):
        self.ctrl = ctrl
        self.exact = exact
        self.engine = Engine(table, reg_reset, name=self.name, exact=exact)
        self.reset()

    def reset(self):
        self.engine.reset()
        self.bank = []
        self.raw = [0] * N_CH
        self.shift = 0
        self.mant = 0
        self.run_r = 0

    @property
    def regs(self):
        return self.engine.regs

    def start(self, inputs):
        """Latch the inputs of the tick at F."""
        self.bank = list(inputs.banks[self.name])
        self.raw = [to_signed(word, RAW_W) for word in inputs.raw]
        self.shift, self.mant, _ = norm_fields(inputs.norm)
        self.run_r = inputs.run & 1

    # engine inputs shared by every unit
    def coef(self, index):
        return self.bank[index] if index < len(self.bank) else 0

    def shift_ext(self, number):
        return self.shift

    def limit(self, pair):
        return 0, 0

    def cond(self, index, number):
        return 0

    def a_ext(self, index, number):
        return 0

    def b_ext(self, index, number):
        return 0

    def side(self, clock):
        """Side logic of one clock, evaluated before the clock's writes land."""

    def round_trig(self, value):
        """Q12.20 to Q2.16, rounding half up."""
        if self.exact:
            return value / 16
        return sat((value + 8) >> 4, 18)

    # state copy for the exact twin
    def load_state(self, other):
        engine = self.engine
        engine.regs = [float(to_signed(v, 32)) if self.exact else v for v in other.engine.regs]
        engine.acc = other.engine.acc
        engine.flags = list(other.engine.flags)
        for name in self.carried:
            value = getattr(other, name)
            setattr(self, name, list(value) if isinstance(value, list) else value)


class CcUnit(Unit):
    name = "cc"
    carried = ("run_r", "run_last_r", "host_ref_r", "k_ff_last", "k_ff_seen", "help_ops",
               "volt_cut", "cut_ilim", "cut_valid", "anchor_valid", "lag")

    # bank words of the host references id+, iq+, id-, iq-
    HOST_REF_WORDS = (19, 20, 23, 24)
    INT_MAX_WORD = 17
    OUT_MAX_WORD = 18
    K_FF_WORD = 15
    R_SS_WORD = 29
    R_G_WORD = 30
    X_G_WORD = 31
    CUT_LAG_WORD = 35
    GAIN_ONE = 1 << 14
    SCALE_ONE = 1 << 16

    # exported cut and anchor, the step against v* and the lag products, and
    # the link hold that resets open, from doc/cc.rst
    CUT_D, CUT_Q = 45, 46
    ANCHOR_D, ANCHOR_Q = 42, 43
    LINK_HOLD = 44
    HOLD_BAND = 1 << 15
    FILT_ID_N, FILT_IQ_N = 39, 40
    LAG_D, LAG_Q = 25, 26
    LAG_SPAN = 1 << 20
    LAG_ONE = 1 << 17
    Q_MAX = (1 << 31) - 1

    # IMAX of the outer bank
    OUTER_IMAX_WORD = 6

    def __init__(self, ctrl, exact=False):
        reset = [0] * ctrl.reg_counts["cc"]
        reset[self.LINK_HOLD] = self.Q_MAX
        super().__init__(ctrl, tables.cc_table(), reset, exact)
        self.cut_engine = Engine(tables.cc_cut_table(), reset, name="cc cut", exact=exact)
        self.reg_names = tables.cc_names()
        self.reg_names.update(tables.cc_cut_names())
        self.help_steps = tables.cc_helper()
        self.help_clocks = tables.helper_clocks()
        self.cut_steps = tables.cc_cut_steps(tables.cc_cut_table(), self.help_steps)
        self.in_cut = False

    def reset(self):
        super().reset()
        self.host_ref_r = 0
        self.run_last_r = 0
        self.k_ff_last = 0
        self.k_ff_seen = 0
        self.help_ops = [(0, 0)]
        self.volt_cut = 0
        self.cut_ilim = 0
        self.cut_valid = 0
        self.anchor_valid = 0
        self.lag = 0
        self.imax = 0

    def start(self, inputs):
        self.run_last_r = self.run_r
        super().start(inputs)

    # cut schedule from the apex, before the frame of the tick
    def cut(self, inputs):
        """Run the cut schedule of the apex that starts the tick of these inputs."""
        self.bank = list(inputs.banks[self.name])
        self.imax = to_signed(inputs.banks["outer"][self.OUTER_IMAX_WORD], 32)
        self.host_ref_r = apex_mode(inputs) & 1
        self.help_ops = [(0, self.help_value(1 << 30))]
        self.volt_cut = 0
        self.cut_ilim = 0
        self.cut_valid = 0
        self.anchor_valid = 0
        main, eng = self.engine, self.cut_engine
        eng.regs, eng.acc, eng.flags = main.regs, main.acc, main.flags
        self.in_cut = True
        for clock in range(eng.done_clock() + 1):
            eng.clock(clock, self)
            self.cut_side(clock)
            eng.commit_clock()
        self.in_cut = False
        main.acc, main.flags = eng.acc, eng.flags

    def cut_side(self, clock):
        # start the helper in the read clock of its steps
        for operation, step, operand, den in self.help_steps:
            if clock == step + 1:
                if den is None:
                    self.help_start(clock, operation, self.regs[operand])
                else:
                    self.help_start(clock, operation, operand, self.regs[den])

        # flag the voltage cut and the current limit winning over it
        if clock == self.cut_steps["scale"] + 1:
            self.volt_cut = int(self.help_value(clock) < self.SCALE_ONE)
        if clock == self.cut_steps["bound"] + 1:
            self.cut_ilim = int(self.volt_cut and self.help_value(clock) < self.SCALE_ONE)

        # keep the lag acting while the reference in use is off its target
        if clock == self.cut_steps["lag_flag"] + 1:
            self.lag = self.lagging()

        # valid bits of the cut and the anchor, the clock after their steps write
        if clock == self.cut_steps["export"] + 3:
            self.cut_valid = 1
        if clock == self.cut_steps["anchor"] + 3:
            self.anchor_valid = 1

    def lagging(self):
        """The voltage cut acts or a lag product is above 2^-7 pu."""
        far = any(abs(self.regs[index]) > self.LAG_SPAN for index in (self.LAG_D, self.LAG_Q))
        return int(bool(self.volt_cut) or far)

    # root and divide helper
    def help_value(self, clock):
        """Helper result held in a clock, from the last operation done by then."""
        done = [value for due, value in self.help_ops if due <= clock]
        return done[-1] if done else 0

    def help_start(self, clock, operation, numerator, denominator=None):
        length = self.help_clocks[operation]
        if operation == "root":
            value = helper_root(numerator, self.exact)
        else:
            if denominator is None:
                denominator = self.help_value(clock)
            value = helper_divide(max(numerator, 0), denominator, self.exact)
        self.help_ops.append((clock + 1 + length, value))

    def keep_lag_b(self):
        """B_EXT 12: one minus the lag gain in Q1.17, 0 when the gates were off in the last tick
        or neither the cut nor the lag acts."""
        if not self.run_r or not (self.volt_cut or self.lag):
            return 0
        keep = self.LAG_ONE - to_signed(self.coef(self.CUT_LAG_WORD), 18)
        return keep if self.exact else sat(keep, 18)

    def scale_b(self, number):
        value = self.help_value(number + 1)
        return value if self.exact else int(value) & 0x3FFFF

    def cut_exports(self):
        """cut_d, cut_q, cut_d_act, cut_q_act, cut_ilim and cut_valid as imb_cc shows them."""
        regs = self.regs
        cut_d, cut_q = regs[self.CUT_D], regs[self.CUT_Q]
        return cut_d, cut_q, int(cut_d != 0), int(cut_q != 0), self.cut_ilim, self.cut_valid

    def anchor(self):
        """anchor_d and anchor_q as imb_cc exports them."""
        return self.regs[self.ANCHOR_D], self.regs[self.ANCHOR_Q]

    def neg_filtered(self):
        """id_n_filt and iq_n_filt as imb_cc shows them."""
        return self.regs[self.FILT_ID_N], self.regs[self.FILT_IQ_N]

    def k_ff(self):
        return to_signed(self.coef(self.K_FF_WORD), 18)

    def _sat18(self, value):
        return value if self.exact else sat(value, 18)

    def _neg_word(self, word):
        return self._sat18(-to_signed(self.coef(word), 18))

    def keep_b(self):
        """B_EXT 5: 1.0 in Q3.14 while running, else 0."""
        return self.GAIN_ONE if self.run_r else 0

    def move_b(self):
        """B_EXT 6: old minus new k_ff while running, else 1 - k_ff."""
        if not self.run_r:
            return self._sat18(self.GAIN_ONE - self.k_ff())
        if not self.k_ff_seen:
            return 0
        return self._sat18(self.k_ff_last - self.k_ff())

    def side(self, clock):
        # keep k_ff in the clock of o_done
        if clock + 1 == self.engine.done_clock():
            self.k_ff_last = self.k_ff()
            self.k_ff_seen = 1

    def feedback(self):
        """dv_d, dv_q, compare backstop and radial backstop, taken after a running tick only."""
        mod = self.ctrl.mod
        if not self.run_last_r:
            return 0, 0, 0, 0
        return mod.dv_d_cur, mod.dv_q_cur, mod.sat_cur, mod.backstop_cur

    def references(self):
        if self.host_ref_r:
            return [to_signed(self.coef(word), 32) for word in self.HOST_REF_WORDS]
        return list(self.ctrl.outer.ref_cur)

    def a_ext(self, index, number):
        if index < 6:
            return self.raw[3 + index]
        sync = self.ctrl.sync
        if index == 6:
            return sync.vp_d()
        if index == 7:
            return sync.vp_q()
        if index == 8:
            return sync.vn_d()
        if index == 9:
            return sync.vn_q()
        if index == 10:
            return sync.sin_cur * 16
        if 11 <= index <= 14:
            return self.references()[index - 11]
        if index in (15, 16):
            return self.feedback()[index - 15]
        if 17 <= index <= 20:
            return sync.v_ab()[index - 17]
        if index == 21:
            return self.ctrl.mod.regs[ModUnit.VLIM]
        if index == 22:
            return self.imax
        if index == 23:
            return self.help_value(number + 1)
        if index == 24:
            return sync.vn_mag()
        if index == 25:
            return getattr(self.ctrl.mod, "damp_share", 0)
        return 0

    def omega_b(self):
        omega = self.ctrl.sync.omega_cur
        return omega / 64 if self.exact else sat((omega + 32) >> 6, 18)

    def b_ext(self, index, number):
        sync = self.ctrl.sync
        if index == 0:
            return self.mant
        if index == 1:
            return sync.cos_cur
        if index == 2:
            return sync.sin_cur
        if index == 3:
            return self.omega_b()
        if index == 4:
            return -self.omega_b() if self.exact else sat(-self.omega_b(), 18)
        if index == 5:
            return self.keep_b()
        if index == 6:
            return self.move_b()
        if index == 7:
            return -sync.sin_cur
        if index == 8:
            return self._neg_word(self.R_SS_WORD)
        if index == 9:
            return self._neg_word(self.X_G_WORD)
        if index == 10:
            return self.scale_b(number)
        if index == 11:
            return self.scale_b(number) - self.SCALE_ONE
        if index == 12:
            return self.keep_lag_b()
        if index == 13:
            return self._neg_word(self.R_G_WORD)
        return 0

    def limit(self, pair):
        if pair in (1, 2):
            high = to_signed(self.coef(self.INT_MAX_WORD if pair == 1 else self.OUT_MAX_WORD), 32)
            return ~high, high
        if pair == 3:
            return 0, 0x7FFFFFFF
        if pair == 4:
            vlim = self.ctrl.mod.regs[ModUnit.VLIM]
            return vlim - self.HOLD_BAND, vlim
        return 0, 0

    def cond(self, index, number):
        flags = self.engine.flags
        _, _, saturated, backstop = self.feedback()
        if index == 0:
            return self.run_r
        if 1 <= index <= 4:
            error, output = ((0, 2), (1, 3), (4, 6), (5, 7))[index - 1]
            held = saturated and flags[error] == flags[output]
            if index >= 3:
                held = held or backstop
            return int(self.run_r and not held)
        if index == 5:
            return self.k_ff_seen
        if index == 6:
            return int(self.k_ff_seen and not self.run_r)
        if index == 7:
            return self.lagging()
        return 0

    def error_output_signs(self):
        """Signs of the four errors of this tick and the four outputs (ed+, eq+, ed-, eq-)."""
        flags = self.engine.flags
        return (flags[0], flags[1], flags[4], flags[5]), (flags[2], flags[3], flags[6], flags[7])


class ModUnit(Unit):
    name = "mod"
    carried = ("run_r", "t_half", "limit_cur", "limit_next", "sat_cur", "sat_next",
               "backstop_cur", "backstop_next", "dv_cur", "dv_next", "helper")
    MAG_MAX = (1 << 31) - 1
    DIV_MAX = (1 << 27) - 1
    QUOT_ONE = 1 << 16

    # operands of the unit's CORDIC requests, in slot order
    DIVIDEND_P = 0x001FFF80
    DIVIDEND_N = to_signed(0xFFE00080, 32)

    # registers of the limit, from doc/mod.rst
    VLIM, VLIM_POS, RAD, C, SEG_SQ, NB, W, DV_D, DV_Q = 6, 15, 18, 20, 23, 24, 25, 4, 5

    # cc registers exported as vbase_nd and vbase_nq, from doc/cc.rst
    VBASE_N = (12, 13)

    def __init__(self, ctrl, exact=False):
        super().__init__(ctrl, tables.mod_table(), [0] * ctrl.reg_counts["mod"], exact)
        self.reg_names = tables.mod_names()
        self.helper_starts, lengths = tables.mod_helper()
        self.helper_clocks = {"root": lengths["root"], "divide": lengths["divide"]}
        self.shadow_clock = tables.mod_shadow_clock()

    def reset(self):
        super().reset()
        self.t_half = 0
        self.limit_cur = self.limit_next = 0
        self.sat_cur = self.sat_next = 0
        self.backstop_cur = self.backstop_next = 0
        self.dv_cur = self.dv_next = (0, 0)
        self.helper = (-1, -1, 0)
        self.shadow = None

    def start(self, inputs):
        super().start(inputs)
        self.t_half = inputs.t_half & 0xFFFF
        self.limit_cur = self.limit_next
        self.sat_cur = self.sat_next
        self.backstop_cur = self.backstop_next
        self.dv_cur = self.dv_next
        self.shadow = None

    @property
    def dv_d_cur(self):
        return self.dv_cur[0]

    @property
    def dv_q_cur(self):
        return self.dv_cur[1]

    # exports of the shares for the feasible limit of imb_cc
    @property
    def vn_share(self):
        return self.regs[30]

    @property
    def damp_share(self):
        return self.regs[31]

    @property
    def vlim_pos(self):
        return self.regs[self.VLIM_POS]

    # side logic of the limit
    def magnitude(self, value):
        return abs(value) if self.exact else min(abs(value), self.MAG_MAX)

    def damp_bound(self):
        cc = self.ctrl.cc.regs
        high, low = sorted((self.magnitude(cc[21]), self.magnitude(cc[22])), reverse=True)
        if self.exact:
            return high + low / 2
        return min(high + ((low + 1) >> 1), self.MAG_MAX)

    def anchor(self):
        """anchor_d and anchor_q of imb_cc."""
        return self.ctrl.cc.anchor()

    def root(self, radicand):
        if self.exact:
            return math.sqrt(max(radicand, 0) * Q_ONE)
        return math.isqrt(max(int(radicand), 0) << 20)

    def divide(self, num, den):
        """Quotient in Q1.16, at most 1.0."""
        if self.exact:
            num, den = max(num, 0), max(den, 0)
            return self.QUOT_ONE if num >= den else num / den * self.QUOT_ONE
        num, den = (min(max(int(value), 0), self.DIV_MAX) for value in (num, den))
        if num >= den:
            return self.QUOT_ONE
        return (num << 16) // den

    def result(self, number):
        """Helper result in the read clock of a step."""
        started, due, value = self.helper
        if number + 1 < due:
            raise RuntimeError(f"mod step {number} reads the helper before its result")
        return value

    def start_helper(self, clock, kind, value):
        self.helper = (clock, clock + self.helper_clocks[kind] + 1, value)

    def quotient_b(self, offset, number):
        value = self.result(number) - offset
        return value if self.exact else to_signed(value, 18)

    def vbase_n(self):
        cc = self.ctrl.cc.regs
        return cc[self.VBASE_N[0]], cc[self.VBASE_N[1]]

    def a_ext(self, index, number):
        regs = self.regs
        cordic = self.ctrl.cordic
        cc = self.ctrl.cc.regs
        if index < 2:
            return self.raw[9 + index]
        if index == 2:
            return cordic.x
        if index == 3:
            return cordic.y
        if index == 4:
            return cordic.z
        if 5 <= index <= 8:
            return cc[30 + index - 5]
        if index in (9, 10):
            return cc[21 + index - 9]
        if index == 11:
            return max(regs[13], regs[16], regs[17])
        if index == 12:
            return min(regs[13], regs[16], regs[17])
        if 13 <= index <= 15:
            return self.raw[6 + index - 13]
        if index == 16:
            return self.damp_bound()
        if index in (17, 18):
            return self.anchor()[index - 17]
        if index == 19:
            return self.result(number)
        return 0

    def b_ext(self, index, number):
        sync = self.ctrl.sync
        if index == 0:
            return self.mant
        if index == 1:
            return sync.cos_mod_cur
        if index == 2:
            return sync.sin_mod_cur
        if index == 3:
            return -sync.sin_mod_cur if self.exact else sat(-sync.sin_mod_cur, 18)
        if index == 4:
            return self.t_half
        if 5 <= index <= 7:
            return 1 if self.regs[21 + index - 5] < 0 else -1
        if index == 8:
            return self.quotient_b(0, number)
        if index == 9:
            return self.quotient_b(self.QUOT_ONE, number)
        if index == 10:
            return -1 if self.regs[self.NB] < 0 else 1
        return 0

    def limit(self, pair):
        regs = self.regs
        if pair == 1:
            return 0, 0x7FFFFFFF
        if pair == 2:
            return 0, regs[6]
        if pair == 3:
            return regs[20], regs[19]
        if pair == 4:
            return 0, self.t_half
        if pair == 5:
            return Q_ONE, 0x7FFFFFFF
        return 0, 0

    def cond(self, index, number):
        if index == 0:
            return self.run_r
        if 1 <= index <= 3:
            return int(self.regs[27 + index - 1] < 0)
        return 0

    def side(self, clock):
        regs = self.regs
        cordic = self.ctrl.cordic
        for number, (offset, _, mode) in cordic.slots_at(OWN_MOD, clock):
            if offset != clock:
                continue
            if number == 0:
                cordic.request(clock, OWN_MOD, mode, regs[2], self.DIVIDEND_P, 0)
            elif number == 1:
                cordic.request(clock, OWN_MOD, mode, regs[3], self.DIVIDEND_N, 0)
            elif number == 2:
                cordic.request(clock, OWN_MOD, mode, *self.vbase_n(), 0)
            elif number == 3:
                cordic.request(clock, OWN_MOD, mode, regs[13], regs[14], 0)
            elif number == 4:
                cordic.request(clock, OWN_MOD, mode, regs[6], 0, cordic.z)

        # roots and divides of the segment, with operands of this clock
        starts = self.helper_starts
        if clock == starts["ROOT_ANCHOR"]:
            self.start_helper(clock, "root", self.root(regs[self.RAD]))
        elif clock == starts["DIV_SCALE"]:
            value = self.divide(regs[self.VLIM_POS], self.result(clock - 1))
            self.start_helper(clock, "divide", value)
        elif clock == starts["ROOT_SEG"]:
            self.start_helper(clock, "root", self.root(regs[self.RAD]))
        elif clock == starts["DIV_SEG"]:
            if regs[self.NB] < 0:
                c = regs[self.C] / 64 if self.exact else regs[self.C] >> 6
                value = self.divide(c, regs[self.W])
            else:
                value = self.divide(regs[self.W], regs[self.SEG_SQ])
            self.start_helper(clock, "divide", value)

        flags = self.engine.flags
        cmp_sat = int(flags[3] or flags[4] or flags[5])

        # shadow request in the write-back clock of the last compare step
        if clock == self.shadow_clock:
            cmp = tuple(int(regs[24 + p]) & 0xFFFF for p in range(3))
            upper = sum(int(regs[27 + p] >= 0) << p for p in range(3))
            self.shadow = cmp + (upper, cmp_sat)

        # applied limit for imb_cc, once every step has written
        if clock == self.engine.n_steps + 3:
            self.dv_next = (regs[self.DV_D], regs[self.DV_Q])
            self.backstop_next = flags[0]
            self.limit_next = int(flags[0] or flags[6] or cmp_sat)
            self.sat_next = cmp_sat


class SyncUnit(Unit):
    name = "sync"
    carried = ("cond_r", "mag_p", "angle_p", "mag_n", "trig_nxt", "trig_cur", "omega_cur",
               "good_count", "bad_count", "flags_r")

    RESET = {34: 0x0010_0000, 35: 0x1000_0000, 40: TRIG_ONE, 42: TRIG_ONE}
    COUNT_MAX = 0xFFFF

    def __init__(self, ctrl, exact=False):
        reset = [self.RESET.get(index, 0) for index in range(ctrl.reg_counts["sync"])]
        super().__init__(ctrl, tables.sync_table(), reset, exact)
        self.reg_names = tables.sync_names()

    def reset(self):
        super().reset()
        self.cond_r = (0, 0, 1)
        self.mag_p = 0
        self.angle_p = 0
        self.mag_n = 0
        self.trig_nxt = [TRIG_ONE, 0, TRIG_ONE, 0]
        self.trig_cur = [TRIG_ONE, 0, TRIG_ONE, 0]
        self.omega_cur = Q_ONE
        self.cond4 = 0
        self.good_count = 0
        self.bad_count = 0
        self.flags_r = 0
        self.requests = {}

    # exports read by the other units
    @property
    def cos_cur(self):
        return self.trig_cur[0]

    @property
    def sin_cur(self):
        return self.trig_cur[1]

    @property
    def cos_mod_cur(self):
        return self.trig_cur[2]

    @property
    def sin_mod_cur(self):
        return self.trig_cur[3]

    def vp_d(self):
        return self.regs[27]

    def vp_q(self):
        return self.regs[28]

    def vn_d(self):
        return self.regs[29]

    def vn_q(self):
        return self.regs[30]

    def v_ab(self):
        """v+ alpha, v+ beta, v- alpha, v- beta of the DSOGI."""
        return self.regs[23], self.regs[24], self.regs[25], self.regs[26]

    def vp_mag(self):
        return self.regs[32]

    def vn_mag(self):
        return self.regs[33]

    def flag_word(self):
        return self.flags_r

    def start(self, inputs):
        super().start(inputs)
        self.trig_cur = list(self.trig_nxt)
        self.omega_cur = self.regs[34]
        self.requests = {}

    def load_state(self, other):
        super().load_state(other)
        self.cond4 = other.cond4

    def a_ext(self, index, number):
        if index < 3:
            return self.raw[index]
        if index == 3:
            return self.mag_p
        if index == 4:
            return self.angle_p
        if index == 5:
            return self.mag_n
        if 6 <= index <= 9:
            return self.trig_nxt[index - 6]
        if index == 10:
            return self.raw[11]
        return 0

    def b_ext(self, index, number):
        if index == 0:
            return self.mant
        if index == 1:
            return self.cos_cur
        if index == 2:
            return self.sin_cur
        if index == 3:
            return -self.sin_cur if self.exact else sat(-self.sin_cur, 18)
        return 0

    def limit(self, pair):
        low = to_signed(self.coef(8), 32)
        high = to_signed(self.coef(9), 32)
        if pair == 1:
            return low, high
        if pair == 2:
            return (to_signed((self.coef(8) & 0xFFFFFF) << 8, 32),
                    to_signed((self.coef(9) & 0xFFFFFF) << 8, 32))
        return 0, 0

    def cond(self, index, number):
        if index == 0:
            return self.run_r
        if 1 <= index <= 3:
            return self.cond_r[index - 1]
        if index == 4:
            return self.cond4
        return 0

    def _wrapped(self, value):
        if self.exact:
            return (value + (1 << 19)) % (1 << 20) - (1 << 19)
        return to_signed(value, 20)

    def side(self, clock):
        regs = self.regs
        cordic = self.ctrl.cordic

        # take the results of the own requests
        due = self.requests.pop(clock, None)
        if due is not None and cordic.valid and cordic.owner == OWN_SYNC:
            if due == 0:
                self.mag_p, self.angle_p = cordic.x, cordic.z
                self.cond4 = int(cordic.x >= to_signed(self.coef(16), 32))
            elif due == 1:
                self.mag_n = cordic.x
            elif due == 2:
                self.trig_nxt[0:2] = [self.round_trig(cordic.x), self.round_trig(cordic.y)]
            elif due == 3:
                self.trig_nxt[2:4] = [self.round_trig(cordic.x), self.round_trig(cordic.y)]

        # raise the own requests
        for number, (offset, _, mode) in cordic.slots_at(OWN_SYNC, clock):
            if offset != clock:
                continue
            if number == 0:
                cordic.request(clock, OWN_SYNC, mode, regs[27], regs[28], 0)
            elif number == 1:
                cordic.request(clock, OWN_SYNC, mode, regs[29], regs[30], 0)
            elif number == 2:
                cordic.request(clock, OWN_SYNC, mode, Q_ONE, 0, self._wrapped(regs[38]))
            else:
                cordic.request(clock, OWN_SYNC, mode, Q_ONE, 0, self._wrapped(regs[39]))
            self.requests[clock + cordic.latency] = number

        # register the angle-wrap conditions from the register file
        angle = regs[36]
        high = int(angle >= 1 << 27)
        low = int(angle < -(1 << 27))
        self.cond_r = (high, low, int(not (high or low)))

        # update the flags in the write-back clock of the last step
        if clock == self.engine.n_steps + 2:
            self._flags()

    def _flags(self):
        regs = self.regs
        error = abs(regs[31])
        magnitude = regs[32]
        clamp = self.engine.flags[0]
        v_min = to_signed(self.coef(16), 32)
        good = error <= to_signed(self.coef(14), 32) and not clamp and magnitude >= v_min
        bad = error > to_signed(self.coef(15), 32) or clamp or magnitude < v_min
        self.good_count = min(self.good_count + 1, self.COUNT_MAX) if good else 0
        self.bad_count = min(self.bad_count + 1, self.COUNT_MAX) if bad else 0

        locked = int(good and self.good_count >= to_signed(self.coef(17), 32))
        loss = (self.flags_r >> 1) & 1
        if bad and self.bad_count >= to_signed(self.coef(18), 32):
            loss = 1
        elif locked:
            loss = 0
        phase_jump = int(error > to_signed(self.coef(13), 32))
        self.flags_r = (locked << 3) | (phase_jump << 2) | (loss << 1) | int(clamp)


SUP_NORMAL, SUP_SAG, SUP_RECOVERY, SUP_TRIP = range(4)
COUNT_MAX = 0xFFFF


def helper_divide(numerator, denominator, exact=False):
    """Divide of the outer helper: 65536 when N >= D, else floor(N * 65536 / D), unsigned."""
    if not exact:
        numerator &= 0xFFFFFFFF
        denominator &= 0xFFFFFFFF
    if numerator >= denominator:
        return 65536
    return numerator * 65536 / denominator if exact else (numerator << 16) // denominator


def helper_root(radicand, exact=False):
    """Root of the outer helper: floor(sqrt(R * 2^20)), 0 for R < 0."""
    if radicand < 0:
        return 0
    return math.sqrt(radicand * (1 << 20)) if exact else math.isqrt(int(radicand) << 20)


def outer_operands(path=tables.DOC / "outer.rst"):
    """B_EXT 3 and 4 as (negated, fraction bits, register), and the registers the helper reads."""
    import re
    text = " ".join(path.read_text().split())
    operands = {}
    for index in (3, 4):
        match = re.search(rf"``B_EXT`` - {index} - ``(-?)q(\d+)\(r(\d+)\)``", text)
        if not match:
            raise tables.TableError(f"{path}: no rounded register operand for B_EXT {index}")
        operands[f"b{index}"] = (match.group(1) == "-", int(match.group(2)), int(match.group(3)))
    patterns = {"numerator": r"Divide - N = r(\d+) \(room\)", "divisor": r"\(room\), D = r(\d+)",
                "root": r"Root - R = r(\d+)", "ramp_dir": r"``iq_nrm - iq_hold`` \(r(\d+)\)",
                "floor": r"floor in r(\d+)"}
    for name, pattern in patterns.items():
        match = re.search(pattern, text)
        if not match:
            raise tables.TableError(f"{path}: no register for the {name}")
        operands[name] = int(match.group(1))
    return operands


def round_q(value, fraction, exact=False):
    """Q12.20 to an 18-bit word with the given fraction bits, rounding half up, saturated."""
    shift = 20 - fraction
    if exact:
        return value / (1 << shift)
    return sat((value + (1 << (shift - 1))) >> shift, 18)


class OuterUnit(Unit):
    """imb_outer: engine, supervisor, helper and the reference copies."""

    name = "outer"
    carried = ("run_r", "state", "state_ticks", "env_count", "helper", "written", "ref_cur",
               "count", "ref_tick")

    NEXT_REFS = (3, 4, 5, 6)
    OUTER_PHASE = 1
    KI_WORD = 2
    KI_RIDE_SHIFT = pkg.schedule_constant("OUTER_KI_RIDE_SHIFT")
    IMAX_WORD = 6
    K_NEG_WORD = 15
    REF_STEP_WORD = 17
    LINK_ERROR = 0
    # engine flags of the step tests of IMAX, |I-| and iq+
    STEP_FLAGS = (3, 4, 5)
    COUNT_MOD = 256

    def __init__(self, ctrl, exact=False):
        super().__init__(ctrl, tables.outer_table(), [0] * ctrl.reg_counts["outer"], exact)
        self.reg_names = tables.outer_names()
        self.clocks = tables.outer_timing()
        self.helper_length = tables.helper_clocks()
        self.operands = outer_operands()

    def reset(self):
        super().reset()
        self.cfg = [0] * 12
        self.tripped = 0
        self.reads = {}
        self.active_tick = False
        self.state = SUP_NORMAL
        self.state_ticks = 0
        self.env_count = [0] * 4
        self.helper = 0
        self.helper_due = None
        self.written = 0
        self.ref_cur = [0, 0, 0, 0]
        self.count = 0
        self.ref_tick = 0
        self.events = [0, 0]

    def start(self, inputs):
        super().start(inputs)
        self.cfg = list(inputs.outer_cfg) if inputs.outer_cfg else [0] * 12
        self.tripped = inputs.tripped & 1
        self.active_tick = inputs.outer_phase == self.OUTER_PHASE
        if self.active_tick:
            self.count = (self.count + 1) % self.COUNT_MOD
        self.events = [0, 0]
        self.reads = {}

    # configuration fields
    def cfg_signed(self, word):
        return to_signed(self.cfg[word], 32)

    @property
    def sup_en(self):
        return (self.cfg[0] >> 2) & 1

    @property
    def droop(self):
        return (self.cfg[0] >> 1) & 1

    @property
    def ramp(self):
        return self.cfg[3] & 0xFFFF

    def exports(self):
        return tuple(to_unsigned(int(value)) for value in self.ref_cur) + (1,)

    def a_ext(self, index, number):
        mod = self.ctrl.mod.regs
        sync = self.ctrl.sync
        value = 0
        if index < 2:
            value = mod[2 + index]
        elif index == 2:
            value = sync.vp_mag()
        elif index == 3:
            value = sync.vn_mag()
        elif index == 4:
            value = sync.vn_d()
        elif index == 5:
            value = sync.vn_q()
        elif index == 6:
            value = self.cut()[1]
        elif index in (7, 8):
            value = self.neg_filtered()[index - 7]
        elif index == 9:
            value = self.ref_cur[1]
        self.reads[index] = value
        return value

    def neg_filtered(self):
        """Filtered id- and iq- of imb_cc, zero from a cc model without them."""
        exports = getattr(self.ctrl.cc, "neg_filtered", None)
        if exports is None:
            return 0, 0
        values = exports()
        return values if self.exact else tuple(to_signed(int(value), 32) for value in values)

    def cut(self):
        """cut_d, cut_q, cut_d_act, cut_q_act, cut_ilim and cut_valid of imb_cc in this clock.

        A cc model without cut_exports reports no cut, as an imb_cc that drives
        its cut fields to zero does.
        """
        exports = getattr(self.ctrl.cc, "cut_exports", None)
        if exports is None:
            return (0, 0, 0, 0, 0, 0)
        cut_d, cut_q, *flags = exports()
        if not self.exact:
            cut_d, cut_q = to_signed(int(cut_d), 32), to_signed(int(cut_q), 32)
        return (cut_d, cut_q, *flags)

    def ki_b(self):
        """B_EXT 5: KI_TS_DC, shifted right in SAG and RECOVERY, or 0 for a step in the
        direction in which imb_cc cut id+."""
        gain = to_signed(self.coef(self.KI_WORD), 18)
        cut_d, _, cut_d_act = self.cut()[:3]
        step_up = (self.regs[self.LINK_ERROR] < 0) == (gain < 0)
        hold = bool(cut_d_act) and ((cut_d < 0) == step_up)
        self.reads["int_hold"] = int(hold)
        self.reads["cut_d"] = cut_d
        if self.state in (SUP_SAG, SUP_RECOVERY):
            gain >>= self.KI_RIDE_SHIFT
        return 0 if hold else gain

    def b_ext(self, index, number):
        if index == 0:
            return self.helper if self.exact else int(self.helper) & 0x3FFFF
        if index == 1:
            return 65536 - self.b_ext(0, number)
        if index == 2:
            gain = to_signed(self.coef(self.K_NEG_WORD), 18)
            return min(abs(gain), (1 << 17) - 1)
        if index in (3, 4):
            negate, fraction, reg = self.operands[f"b{index}"]
            value = round_q(self.regs[reg], fraction, self.exact)
            if negate:
                value = -value if self.exact else sat(-value, 18)
            return value
        if index == 5:
            return self.ki_b()
        return 0

    def limit(self, pair):
        if pair == 1:
            return 0, 0x7FFFFFFF
        if pair == 2:
            root = self.helper if self.exact else int(self.helper) & 0xFFFFFFFF
            high = max(root, self.regs[self.operands["floor"]])
            return (-high - 1 if self.exact else ~high), high
        if pair == 3:
            return 0, to_signed(self.coef(self.IMAX_WORD), 32)
        if pair == 4:
            root = self.helper if self.exact else int(self.helper) & 0xFFFFFFFF
            return root, 0x7FFFFFFF
        if pair == 5:
            step = to_signed(self.coef(self.REF_STEP_WORD), 32)
            return (-step - 1 if self.exact else ~step), step
        if pair == 6:
            if self.skip_clamp():
                return -0x80000000, 0x7FFFFFFF
            return self.limit(2)
        return 0, 0

    def skip_clamp(self):
        """iq+, |I-| or IMAX stepped by more than REF_STEP since the last outer tick."""
        skip = any(self.engine.flags[index] for index in self.STEP_FLAGS)
        self.reads["skip"] = int(skip)
        return skip

    def cond(self, index, number):
        if index == 0:
            return self.run_r and self.state != SUP_TRIP
        if index == 1:
            return self.droop
        if index == 2:
            return self.state == SUP_SAG
        if index == 3:
            return self.state in (SUP_SAG, SUP_RECOVERY)
        return 0

    def ramp_hold(self):
        """A cut of iq+ against the direction in which the recovery ramp moves it."""
        direction = self.regs[self.operands["ramp_dir"]]
        _, cut_q, _, cut_q_act = self.cut()[:4]
        self.reads["cut_q_sup"] = cut_q
        return bool(cut_q_act) and direction != 0 and ((direction < 0) != (cut_q < 0))

    def supervise(self, clock):
        """The evaluation in clock S."""
        vm = self.ctrl.sync.vp_mag()
        tripped = self.tripped
        self.reads["vm"] = vm
        self.reads["tripped"] = tripped
        state = self.state
        held = self.ramp_hold() and state == SUP_RECOVERY
        self.reads["ramp_hold"] = int(held)
        active = self.sup_en and self.run_r and state != SUP_TRIP
        runs_out = False
        for index in range(4):
            below = vm < self.cfg_signed(4 + index)
            self.env_count[index] = min(self.env_count[index] + 1, COUNT_MAX) \
                if active and below else 0
            allowed = self.cfg[8 + index] & 0xFFFF
            if active and allowed and self.env_count[index] >= allowed:
                runs_out = True

        if state == SUP_TRIP:
            next_state = SUP_TRIP if tripped else SUP_NORMAL
        elif not (self.sup_en and self.run_r):
            next_state = SUP_NORMAL
        elif runs_out:
            next_state = SUP_TRIP
        elif state == SUP_NORMAL and vm < self.cfg_signed(1):
            next_state = SUP_SAG
        elif state == SUP_SAG and vm > self.cfg_signed(2):
            next_state = SUP_RECOVERY
        elif state == SUP_RECOVERY and vm < self.cfg_signed(1):
            next_state = SUP_SAG
        elif state == SUP_RECOVERY and not held and self.state_ticks + 1 >= self.ramp:
            next_state = SUP_NORMAL
        else:
            next_state = state

        changed = next_state != state
        if changed:
            self.state_ticks = 0
        elif not held:
            self.state_ticks = min(self.state_ticks + 1, COUNT_MAX)
        if next_state == SUP_TRIP:
            self.env_count = [0] * 4
        self.state = next_state
        self.events = [int(changed and next_state == SUP_TRIP), int(changed)]

    def start_helper(self, clock, operation, value):
        self.helper_due = (clock + 1 + self.helper_length[operation], value)

    def pre(self, clock):
        """Load the helper result in its valid clock."""
        if self.helper_due is not None and clock >= self.helper_due[0]:
            self.helper = self.helper_due[1]
            self.helper_due = None

    def side(self, clock):
        if not self.active_tick:
            return
        if clock == self.clocks["supervisor"]:
            self.supervise(clock)
        elif clock == self.clocks["ramp"]:
            if self.state == SUP_RECOVERY:
                numerator, denominator = self.state_ticks, max(self.ramp, 1)
            elif self.state == SUP_SAG:
                numerator, denominator = 0, 1
            else:
                numerator, denominator = 1, 1
            self.start_helper(clock, "divide", helper_divide(numerator, denominator, self.exact))
        elif clock == self.clocks["scale"]:
            self.start_helper(clock, "divide",
                              helper_divide(self.regs[self.operands["numerator"]],
                                            self.regs[self.operands["divisor"]], self.exact))
        elif clock in (self.clocks["i_neg_root"], self.clocks["root"]):
            self.start_helper(clock, "root",
                              helper_root(self.regs[self.operands["root"]], self.exact))
        elif clock == self.engine.n_steps + 2:
            self.written = 1

    def apex(self):
        """Move a complete next copy of the references to the current copy."""
        if self.written:
            self.ref_cur = [self.regs[index] for index in self.NEXT_REFS]
            self.ref_tick = self.count
            self.written = 0


class CtrlModel:
    """imb_ctrl: the three engine units and the shared CORDIC, clock by clock."""

    def __init__(self, exact=False, dense=None):
        self.exact = exact
        self.dense = tickplan.DENSE if dense is None else dense
        self.plans = {}
        self.reg_counts = pkg.register_counts()
        self.cordic = CordicPort(exact=exact)
        self.sync = SyncUnit(self, exact)
        self.cc = CcUnit(self, exact)
        self.mod = ModUnit(self, exact)
        self.outer = OuterUnit(self, exact)
        self.unit_list = [self.sync, self.cc, self.mod, self.outer]
        self.units = [unit.name for unit in self.unit_list]
        self.has_shadow = True

    def exact_twin(self):
        return CtrlModel(exact=True, dense=self.dense)

    def reset(self):
        self.cordic.reset()
        for unit in self.unit_list:
            unit.reset()

    def load_state(self, other):
        self.cordic.reset()
        self.cordic.x, self.cordic.y, self.cordic.z = other.cordic.x, other.cordic.y, other.cordic.z
        for mine, theirs in zip(self.unit_list, other.unit_list):
            mine.load_state(theirs)

    def reg_names(self, unit):
        return getattr(self, unit).reg_names

    def reg_name(self, unit, index):
        return self.reg_names(unit).get(index, "")

    def run_tick(self, inputs):
        """One tick from F to the apex that ends it."""
        out = TickOutputs()
        self.cc.cut(inputs)
        for unit in self.unit_list:
            unit.start(inputs)
        out.outer_exp = self.outer.exports()
        active = [unit for unit in self.unit_list
                  if unit is not self.outer or self.outer.active_tick]
        done = {unit.name: unit.engine.done_clock() for unit in active}
        last = max(list(done.values()) + [offset + self.cordic.latency
                                          for offset, _, _ in self.cordic.slots]) + 1

        # visit only the clocks in which a unit reads, writes or acts
        key = (tuple(unit.name for unit in active), last)
        plan = self.plans.get(key)
        if plan is None:
            plan = self.plans[key] = tickplan.build(self, active, last, self.dense)
        cordic_clock = self.cordic.clock
        outer_pre = self.outer.pre

        for clock, clocked, sides, commits, finish in plan:
            cordic_clock(clock)
            outer_pre(clock)
            for engine_clock, unit in clocked:
                engine_clock(unit)
            for side in sides:
                side(clock)
            for commit in commits:
                commit()
            for unit in finish:
                out.regs[unit.name] = self._words(unit.engine.regs)
                out.flags[unit.name] = unit.engine.flag_word

        out.shadow = self.mod.shadow
        out.sync_flags = self.sync.flag_word()
        self.outer.apex()
        out.supervisor = (self.outer.state, self.outer.state_ticks) + tuple(self.outer.events)
        return out

    def _words(self, regs):
        if self.exact:
            return list(regs)
        return [to_unsigned(value) for value in regs]
