"""Bit-exact model of one control tick"""
from dataclasses import dataclass, field

from . import tables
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


@dataclass
class TickOutputs:
    regs: dict = field(default_factory=dict)
    flags: dict = field(default_factory=dict)
    shadow: tuple = None
    sync_flags: int = None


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
    carried = ("run_r",)

    def __init__(self, ctrl, exact=False):
        super().__init__(ctrl, tables.cc_table(), [0] * 64, exact)
        self.reg_names = tables.cc_names()

    def a_ext(self, index, number):
        if index < 6:
            return self.raw[3 + index]
        sync = self.ctrl.sync
        if index == 6:
            return sync.vp_d()
        if index == 7:
            return sync.vp_q()
        return 0

    def b_ext(self, index, number):
        sync = self.ctrl.sync
        if index == 0:
            return self.mant
        if index == 1:
            return sync.cos_cur
        if index == 2:
            return sync.sin_cur
        if index == 3:
            omega = sync.omega_cur
            return omega / 64 if self.exact else sat((omega + 32) >> 6, 18)
        return 0

    def limit(self, pair):
        if pair in (1, 2):
            high = to_signed(self.coef(16 + pair), 32)
            return ~high, high
        return 0, 0

    def cond(self, index, number):
        flags = self.engine.flags
        limit = self.ctrl.mod.limit_cur
        if index == 0:
            return self.run_r
        if index == 1:
            return self.run_r and not (limit and flags[0] == flags[2])
        if index == 2:
            return self.run_r and not (limit and flags[1] == flags[3])
        return 0


class ModUnit(Unit):
    name = "mod"
    carried = ("run_r", "t_half", "limit_cur", "limit_next")

    # operands of the unit's CORDIC requests, in slot order
    DIVIDEND_P = 0x001FFF80
    DIVIDEND_N = to_signed(0xFFE00080, 32)

    def __init__(self, ctrl, exact=False):
        super().__init__(ctrl, tables.mod_table(), [0] * 64, exact)
        self.reg_names = tables.mod_names()

    def reset(self):
        super().reset()
        self.t_half = 0
        self.limit_cur = 0
        self.limit_next = 0
        self.shadow = None

    def start(self, inputs):
        super().start(inputs)
        self.t_half = inputs.t_half & 0xFFFF
        self.limit_cur = self.limit_next
        self.shadow = None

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
        slots = [s for s in cordic.slots if s[1] == OWN_MOD]
        for number, (offset, _, mode) in enumerate(slots):
            if offset != clock:
                continue
            if number == 0:
                cordic.request(clock, OWN_MOD, mode, regs[2], self.DIVIDEND_P, 0)
            elif number == 1:
                cordic.request(clock, OWN_MOD, mode, regs[3], self.DIVIDEND_N, 0)
            elif number == 2:
                cordic.request(clock, OWN_MOD, mode, regs[13], regs[14], 0)
            elif number == 3:
                cordic.request(clock, OWN_MOD, mode, regs[6], 0, cordic.z)

        # shadow request in the write-back clock of the last step
        if clock == self.engine.n_steps + 2:
            flags = self.engine.flags
            cmp = tuple(int(regs[33 + p]) & 0xFFFF for p in range(3))
            upper = sum(int(regs[27 + p] >= 0) << p for p in range(3))
            cmp_sat = int(flags[3] or flags[4] or flags[5])
            self.shadow = cmp + (upper, cmp_sat)
            self.limit_next = int(flags[0] or cmp_sat)


class SyncUnit(Unit):
    name = "sync"
    carried = ("cond_r", "mag_p", "angle_p", "mag_n", "trig_nxt", "trig_cur", "omega_cur",
               "good_count", "bad_count", "flags_r")

    RESET = {34: 0x0010_0000, 35: 0x1000_0000, 40: TRIG_ONE, 42: TRIG_ONE}
    COUNT_MAX = 0xFFFF

    def __init__(self, ctrl, exact=False):
        reset = [self.RESET.get(index, 0) for index in range(64)]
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
        slots = [s for s in cordic.slots if s[1] == OWN_SYNC]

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
        for number, (offset, _, mode) in enumerate(slots):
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


class CtrlModel:
    """imb_ctrl: the three engine units and the shared CORDIC, clock by clock."""

    def __init__(self, exact=False):
        self.exact = exact
        self.cordic = CordicPort(exact=exact)
        self.sync = SyncUnit(self, exact)
        self.cc = CcUnit(self, exact)
        self.mod = ModUnit(self, exact)
        self.unit_list = [self.sync, self.cc, self.mod]
        self.units = [unit.name for unit in self.unit_list]
        self.has_shadow = True

    def exact_twin(self):
        return CtrlModel(exact=True)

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
        out = TickOutputs()
        for unit in self.unit_list:
            unit.start(inputs)
        done = {unit.name: unit.engine.done_clock() for unit in self.unit_list}
        last = max(done.values()) + 1

        for clock in range(last + 1):
            self.cordic.clock(clock)
            for unit in self.unit_list:
                unit.engine.clock(clock, unit)
            for unit in self.unit_list:
                unit.side(clock)
            for unit in self.unit_list:
                unit.engine.commit_clock()
            for unit in self.unit_list:
                if clock + 1 == done[unit.name]:
                    out.regs[unit.name] = self._words(unit.engine.regs)
                    out.flags[unit.name] = unit.engine.flag_word

        out.shadow = self.mod.shadow
        out.sync_flags = self.sync.flag_word()
        return out

    def _words(self, regs):
        if self.exact:
            return list(regs)
        return [to_unsigned(value) for value in regs]
