"""Floating-point model of the whole control law"""
import math
import re
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np
from scipy import linalg

from .loop import F_BASE, OMEGA_BASE, TS
from .outer import TRIP, OuterFloat, OuterInputs, q_value

# testbench bases
V_BASE = 563.3826
I_BASE = 1183.3
S_BASE = 1.5 * V_BASE * I_BASE
ROTATE = np.exp(2j * math.pi / 3)
TURN = 2 * math.pi

# saturation level of the modulator channels, 240/256 of full scale
SAT_CURRENT = 3.0 * 240 / 256
SAT_VOLTAGE = 2.0 * 240 / 256

PKG = Path(__file__).resolve().parents[3] / "rtl" / "pkg"

# reset values of the feasible-reference words, in pu, with r_ss and x_dec as their words give them
R_SS = 0x52 / 2.0**14
V_MARGIN = 0.014
K_DAMP_LPF = 2.0**-5
K_VN_LPF = 2.0**-8
I_FLOOR = 0.04
K_CUT_LAG = 2.0**-6
CUT_LAG_END = 2.0**-7

# link hold of VLIM', fixed in imb_cc: rise per tick, and the band below VLIM that it jumps to
VLIM_RISE = 2.0**-14
VLIM_BAND = 2.0**-5

def signed18(word):
    word &= 0x3FFFF
    return word - (1 << 18) if word >> 17 else word


def signed32(word):
    word &= 0xFFFFFFFF
    return word - (1 << 32) if word >> 31 else word


def q20(word):
    return signed32(word) / float(1 << 20)


def word_list(text, name):
    """Words of a reset array literal of the register package, word 0 first."""
    body = re.search(rf"{name}\s*=\s*\{{(.*?)\}};", text, re.S)
    if not body:
        raise ValueError(f"{name} not found")
    words = [int(w.replace("_", ""), 16 if base == "h" else 10)
             for base, w in re.findall(r"32'(?:s?)([hd])([0-9A-Fa-f_]+)", body.group(1))]
    return words[::-1]


def sync_words(text):
    """Named reset words of the imb_sync bank."""
    body = re.search(r"SYNC_COEF_DEFAULT\s*=\s*'\{(.*?)\};", text, re.S)
    if not body:
        raise ValueError("SYNC_COEF_DEFAULT not found")
    words = {}
    for name, value in re.findall(r"(\w+):\s*([^,\n]+)", body.group(1)):
        value = value.strip()
        if value == "'0":
            words[name] = 0
            continue
        base, digits = re.fullmatch(r"32'(?:s?)([hd])([0-9A-Fa-f_]+)", value).groups()
        words[name] = int(digits.replace("_", ""), 16 if base == "h" else 10)
    return words


@dataclass
class Bank:
    """Every gain of the control law in real units."""

    # imb_cc
    kp: float = 1.0
    ki_ts: float = 2.0**-10
    x_dec: float = 0.14
    k_ff: float = 0.5
    k_d: float = 2.0
    int_max: float = 1.5
    out_max: float = 2.0
    kp_n: float = 1.0
    ki_ts_n: float = 2.0**-10
    k_lpf: float = 0x70F / 2.0**17
    k_track: float = 2.0**-10
    c_f: float = 0.05

    # imb_sync
    pll_kp: float = 3.770
    pll_ki: float = 0.011103
    freq_lo: float = 0.9
    freq_hi: float = 1.1
    dsogi_k: float = math.sqrt(2.0)
    pj_lim: float = 10.0 / 360.0
    lock_err: float = 2.0 / 360.0
    los_err: float = 30.0 / 360.0
    v_min: float = 0.1
    lock_ticks: int = 160
    los_ticks: int = 1600

    # imb_mod
    k_lim: float = 75674 / 2.0**17

    # feasible references of imb_cc
    r_ss: float = R_SS
    r_g: float = 0.0
    x_g: float = 0.0
    v_margin: float = V_MARGIN
    k_damp_lpf: float = K_DAMP_LPF
    k_vn_lpf: float = K_VN_LPF
    k_cut_lag: float = K_CUT_LAG

    # import floor of imb_outer
    i_floor: float = I_FLOOR

    # imb_outer bank and configuration words
    outer_bank: list = field(default_factory=list)
    outer_cfg: list = field(default_factory=list)

    @property
    def z_filter(self):
        return complex(self.r_ss, self.x_dec)

    @property
    def z_grid(self):
        return complex(self.r_g, self.x_g)


def named_words(text, struct, reset):
    """Reset word of every field of a bank struct, by field name."""
    body = re.search(rf"typedef struct packed \{{([^{{}}]*)\}}\s*{struct};", text)
    if not body:
        raise ValueError(f"{struct} not found")
    names = []
    for count, name in re.findall(r"logic\s*(?:\[(\d+):0\])?\s*\[31:0\]\s*(\w+)\s*;",
                                  body.group(1))[::-1]:
        size = int(count) + 1 if count else 1
        names += [name] if size == 1 else [f"{name}{index}" for index in range(size)]
    words = word_list(text, reset)
    if len(names) != len(words):
        raise ValueError(f"{struct}: {len(names)} fields but {len(words)} reset words")
    return dict(zip(names, words))


# words of the feasible references: bank, field, conversion
CUT_WORDS = (("cc", "r_ss", "coef"), ("cc", "r_g", "coef"), ("cc", "x_g", "coef"),
             ("cc", "v_margin", "q20"), ("cc", "k_damp_lpf", "lpf"), ("cc", "k_vn_lpf", "lpf"),
             ("cc", "k_cut_lag", "lpf"), ("outer", "i_floor", "q20"))


def cut_words(pkg=PKG):
    """The feasible-reference words that the register package holds, in real units.

    A word that the package does not hold by this name is left out, so the
    caller keeps the value of the model and can say so.
    """
    texts = {"cc": ((pkg / "imb_reg_cc.svh").read_text(), "cc_coef_t", "CC_BANK_RESET"),
             "outer": ((pkg / "imb_reg_outer.svh").read_text(), "outer_coef_t",
                       "OUTER_BANK_RESET")}
    named = {bank: named_words(*item) for bank, item in texts.items()}
    convert = {"coef": lambda w: signed18(w) / 2.0**14, "q20": q20,
               "lpf": lambda w: signed18(w) / 2.0**17}
    return {name: convert[kind](named[bank][name])
            for bank, name, kind in CUT_WORDS if name in named[bank]}


def reset_bank(pkg=PKG):
    """The reset values of the register package as a Bank."""
    cc = word_list((pkg / "imb_reg_cc.svh").read_text(), "CC_BANK_RESET")
    sync = sync_words((pkg / "imb_reg_sync.svh").read_text())
    outer_text = (pkg / "imb_reg_outer.svh").read_text()
    mod = word_list((pkg / "imb_reg_mod.svh").read_text(), "MOD_BANK_RESET")

    def coef(word):
        return signed18(word) / 2.0**14

    return Bank(
        kp=coef(cc[12]), ki_ts=signed18(cc[13]) / 2.0**18, x_dec=coef(cc[14]), k_ff=coef(cc[15]),
        k_d=coef(cc[16]), int_max=q20(cc[17]), out_max=q20(cc[18]), kp_n=coef(cc[21]),
        ki_ts_n=signed18(cc[22]) / 2.0**18, k_lpf=signed18(cc[25]) / 2.0**17,
        k_track=coef(cc[27]), c_f=signed18(cc[28]) / 2.0**18,
        k_lim=signed18(mod[4]) / 2.0**17,
        pll_kp=signed18(sync["kp"]) / 2.0**14, pll_ki=signed18(sync["ki"]) / 2.0**22,
        freq_lo=q20(sync["freq_lo"]), freq_hi=q20(sync["freq_hi"]),
        dsogi_k=signed18(sync["dsogi_k"]) / 2.0**14, pj_lim=q20(sync["pj_lim"]),
        lock_err=q20(sync["lock_err"]), los_err=q20(sync["los_err"]), v_min=q20(sync["v_min"]),
        lock_ticks=sync["lock_ticks"], los_ticks=sync["los_ticks"],
        outer_bank=word_list(outer_text, "OUTER_BANK_RESET"),
        outer_cfg=word_list(outer_text, "OUTER_CFG_RESET"), **cut_words(pkg))


@dataclass
class Grid:
    """Thevenin grid, LCL filter and DC link of the testbench, in per unit and volts."""

    scr: float = 6.0
    x_over_r: float = 10.0
    l1: float = 0.10
    cf: float = 0.05
    l2: float = 0.04
    r1: float = 0.005
    r2: float = 0.005
    c_half: float = 10.0e-3
    pv_isc: float = 500.0
    pv_voc: float = 1200.0
    pv_vk: float = 20.0
    r_load: float = 0.0
    dc_stiff: bool = False
    zero_sequence: bool = False

    @property
    def z_grid(self):
        if self.scr <= 0:
            return 0.0, 0.0
        r = (1.0 / self.scr) / math.hypot(1.0, self.x_over_r)
        return r, r * self.x_over_r


class Plant:
    """LCL and grid in alpha-beta, stepped exactly over one tick.

    The converter voltage is held over the tick, the grid source turns at the
    grid frequency. The circuit has three wires, so a zero-sequence grid
    voltage drives no current. ``zero_sequence`` ties the filter star to the
    grid neutral instead, as the testbench plant once did, and keeps that
    current as a third (real) set of states.
    """

    def __init__(self, grid, ts=TS):
        self.grid = grid
        rg, xg = grid.z_grid
        l2 = grid.l2 + xg
        r2 = grid.r2 + rg
        w = OMEGA_BASE
        a = np.array([[-w * grid.r1 / grid.l1, -w / grid.l1, 0.0],
                      [w / grid.cf, 0.0, -w / grid.cf],
                      [0.0, w / l2, -w * r2 / l2]])
        b = np.array([w / grid.l1, 0.0, 0.0])
        g = np.array([0.0, 0.0, -w / l2])
        self.phi = linalg.expm(a * ts)
        self.gamma = np.linalg.solve(a, (self.phi - np.eye(3)) @ b)

        # integrate a source turning at +omega and at -omega over one tick
        self.psi = {}
        for sign in (1, -1):
            aug = np.zeros((4, 4), dtype=complex)
            aug[:3, :3] = a
            aug[:3, 3] = g
            aug[3, 3] = sign * 1j * w
            self.psi[sign] = linalg.expm(aug * ts)[:3, 3]
        self.ts = ts
        self.t = 0.0
        self.x = np.zeros(3, dtype=complex)
        self.x0 = np.zeros(3, dtype=complex)
        self.e_pos = 1.0 + 0j
        self.e_neg = 0j
        self.e_zero = 0j
        self.vdc = 2 * V_BASE
        self.gates = False
        self.hold_link = False

    def set_source(self, retained=(1.0, 1.0, 1.0), jump_deg=0.0):
        jump = np.exp(1j * math.radians(jump_deg))
        m = np.asarray(retained, dtype=float)
        self.e_pos = m.mean() * jump
        self.e_neg = (m[0] + m[1] * ROTATE**2 + m[2] * ROTATE) / 3 * np.conj(jump)
        self.e_zero = (m[0] + m[1] * ROTATE**-1 + m[2] * ROTATE**-2) / 3 * jump
        if not self.grid.zero_sequence:
            self.e_zero = 0j

    def settle(self):
        """No-load steady state with the gates off (converter current zero)."""
        rot = np.exp(1j * OMEGA_BASE * self.t)
        rg, xg = self.grid.z_grid
        z_line = 1j * (self.grid.l2 + xg) + self.grid.r2 + rg
        vc = self.e_pos / (1 + 1j * self.grid.cf * z_line)
        self.x = np.array([0j, vc, -1j * self.grid.cf * vc]) * rot

    def pv_current(self, vdc):
        g = self.grid
        i = g.pv_isc * (1.0 - math.exp(min(50.0, (vdc - g.pv_voc) / g.pv_vk)))
        return max(0.0, i)

    def step(self, u):
        """Advance one tick with the converter voltage u (alpha-beta, pu)."""
        rot = np.exp(1j * OMEGA_BASE * self.t)
        i1_before = self.x[0]
        # hold i1 at zero while the gates are off (no diode conduction)
        if not self.gates:
            u = self.x[1]
        x = self.phi @ self.x + self.gamma * u
        x = x + self.psi[1] * (self.e_pos * rot) + self.psi[-1] * (self.e_neg * np.conj(rot))
        if not self.gates:
            x[0] = 0j
        self.x = x
        self.x0 = self.phi @ self.x0 + self.psi[1] * (self.e_zero * rot)
        if not self.gates:
            self.x0[0] = 0j

        # step the DC link in four Euler steps
        power = (u * np.conj(0.5 * (i1_before + x[0]))).real * S_BASE if self.gates else 0.0
        g = self.grid
        if not (g.dc_stiff or self.hold_link):
            c = g.c_half / 2
            for _ in range(4):
                load = self.vdc / g.r_load if g.r_load > 0 else 0.0
                current = self.pv_current(self.vdc) - load - power / max(self.vdc, 1.0)
                self.vdc += self.ts / 4 * current / c
        self.t += self.ts

    def phases(self, vector, zero=0.0):
        return [(vector * np.conj(ROTATE**p)).real + zero for p in range(3)]

    def sample(self):
        """Phase values as the channels see them: vc, i2 (grid) and i1 (converter)."""
        zero = self.x0.real
        return (self.phases(self.x[1], zero[1]), self.phases(self.x[2], zero[2]),
                self.phases(self.x[0], zero[0]))


def clarke(abc):
    a, b, c = abc
    return complex((2 * a - b - c) / 3, (b - c) / math.sqrt(3))


class Sync:
    """DSOGI, sequence separation and SRF-PLL of imb_sync."""

    def __init__(self, bank):
        self.bank = bank
        self.x1 = np.zeros(2)
        self.x2 = np.zeros(2)
        self.u_prev = np.zeros(2)
        self.omega = 1.0
        self.integ = 1.0
        self.theta = 0.0
        self.good = 0
        self.bad = 0
        self.locked = False
        self.loss = False
        self.phase_jump = False
        self.vp = 0j
        self.vn = 0j
        self.pos_ab = 0j
        self.neg_ab = 0j

    def tick(self, v_ab):
        b = self.bank
        w = self.omega * OMEGA_BASE * TS
        x1_new = self.x1 + w * (b.dsogi_k * (self.u_prev - self.x1) - self.x2 - w / 2 * self.u_prev)
        self.x2 = self.x2 + w / 2 * (self.x1 + x1_new)
        self.x1 = x1_new
        self.u_prev = np.array([v_ab.real, v_ab.imag])
        (x1a, x1b), (x2a, x2b) = self.x1, self.x2
        pos = complex(x1a - x2b, x2a + x1b) / 2
        neg = complex(x1a + x2b, x1b - x2a) / 2
        self.pos_ab, self.neg_ab = pos, neg

        # turn both sequences with the predicted angle
        theta = self.theta
        rot = np.exp(-1j * TURN * theta)
        self.vp = pos * rot
        self.vn = neg * np.conj(rot)
        magnitude = abs(self.vp)
        error = math.atan2(self.vp.imag, self.vp.real) / TURN if magnitude >= b.v_min else 0.0

        # step the PLL, its integrator stopped while clamped
        omega = self.integ + (b.pll_kp + b.pll_ki) * error
        clamped = omega < b.freq_lo or omega > b.freq_hi
        omega_prev = self.omega
        self.omega = min(b.freq_hi, max(b.freq_lo, omega))
        if not clamped:
            self.integ = min(b.freq_hi, max(b.freq_lo, self.integ + b.pll_ki * error))

        # count good and bad ticks
        good = abs(error) <= b.lock_err and not clamped and magnitude >= b.v_min
        bad = abs(error) > b.los_err or clamped or magnitude < b.v_min
        self.good = self.good + 1 if good else 0
        self.bad = self.bad + 1 if bad else 0
        self.locked = good and self.good >= b.lock_ticks
        if bad and self.bad >= b.los_ticks:
            self.loss = True
        elif self.locked:
            self.loss = False
        self.phase_jump = abs(error) > b.pj_lim

        # predict the angle and the modulation angle of the next tick
        park = theta
        self.theta = theta + self.omega * F_BASE * TS
        self.theta -= math.floor(self.theta + 0.5)
        modulation = self.theta + 1.5 * self.omega * F_BASE * TS
        return park, modulation, omega_prev


def limit_anchor(request, vlim, anchor):
    """Point where the segment from the anchor to the request leaves VLIM+.

    An anchor outside VLIM+ is scaled onto it first, and the segment then
    starts from the scaled anchor, so the point moves smoothly as the anchor
    crosses the circle.
    """
    if abs(request) <= vlim:
        return request
    start = anchor * min(1.0, vlim / abs(anchor)) if abs(anchor) > 0 else 0j
    step = request - start
    square = abs(step) ** 2
    if square == 0:
        return start
    along = (start * step.conjugate()).real
    room = max(0.0, vlim * vlim - abs(anchor) ** 2)
    t = min(1.0, (math.sqrt(along * along + square * room) - along) / square)
    return start + t * step


@dataclass
class Cut:
    """Feasible positive-sequence reference of one tick, its flags and its anchor."""

    reference: complex = 0j
    size: complex = 0j
    voltage: bool = False
    ilim: bool = False
    vlim: float = 0.0
    lagged: bool = False
    anchor: complex = 0j

    @property
    def active(self):
        return self.size != 0


def feasible_reference(ref_pos, ref_neg, v_source, vlim_cut, imax, bank, before=None,
                       lagging=False, running=True):
    """Cut a positive-sequence reference to what the link can drive and IMAX allows.

    v_source is the source voltage seen through Z_g, vlim_cut VLIM' of this
    tick, before the reference in use of the previous tick and lagging
    whether it was still following a cut. While the gates are off (running
    false) the cut passes without the lag, so that the gate enable starts
    from the cut of its own references.
    """
    impedance = bank.z_filter + bank.z_grid
    v_star = v_source + impedance * ref_pos

    # scale v* radially onto VLIM'
    target = ref_pos
    voltage = abs(v_star) > vlim_cut
    if voltage:
        v_cut = vlim_cut / abs(v_star) * v_star
        target = (v_cut - v_source) / impedance

    # follow the cut and the return from it through the lag
    reference = target
    lagged = voltage and not running
    if running and before is not None and (voltage or lagging):
        reference = before + bank.k_cut_lag * (target - before)
        lagged = voltage or max(abs(target.real - reference.real),
                                abs(target.imag - reference.imag)) > CUT_LAG_END
        if not lagged:
            reference = target

    # bound by IMAX - |I-|, the current limit winning
    i_lim = max(0.0, imax - abs(ref_neg))
    ilim = False
    if abs(reference) > i_lim:
        reference *= i_lim / abs(reference)
        ilim = voltage
    return Cut(reference, reference - ref_pos, voltage, ilim, vlim_cut, lagged,
               v_source + impedance * reference)


class Limit:
    """VLIM' of the cut, from quantities of the previous tick only."""

    def __init__(self):
        self.hold = 0.0
        self.negative = 0.0
        self.damp = 0.0

    def tick(self, vlim_before, vn_before, damp_share, bank, running):
        """Step the link hold and the two share filters; returns VLIM'."""
        self.negative += bank.k_vn_lpf * (vn_before - self.negative)

        # The damping term is not applied while the gates are off, so an LC ring left by a
        # trip must not count.
        if not running:
            self.hold, self.damp = vlim_before, 0.0
        else:
            # A raised link is taken at once down to the band, and only the band rises
            # slowly, which keeps the 100 Hz ripple of an unbalanced sag out of VLIM'.
            self.hold = min(vlim_before, max(self.hold + VLIM_RISE, vlim_before - VLIM_BAND))
            self.damp += bank.k_damp_lpf * (damp_share - self.damp)
        limit = max(0.0, self.hold - self.negative - self.damp - bank.v_margin)

        # Load the negative filter while the gates are off, after VLIM' is formed as imb_cc
        # does, so the |v-dq| of the PLL lock is not carried into the gate enable.
        if not running:
            self.negative = vn_before
        return limit


def clamp(z, limit):
    return complex(max(-limit, min(limit, z.real)), max(-limit, min(limit, z.imag)))


class Control:
    """imb_cc, imb_mod and imb_outer of one tick, in real numbers."""

    def __init__(self, bank):
        self.bank = bank
        self.sync = Sync(bank)
        self.outer = OuterFloat()
        self.run = False
        self.x_pos = 0j
        self.x_neg = 0j
        self.f_pos = 0j
        self.f_neg = 0j
        self.track = 0j
        self.backstop = False
        self.limited = False
        self.refs = (0.0, 0.0, 0.0, 0.0)
        self.refs_next = None
        self.host_refs = None
        self.modulation = 0.0
        self.k_ff_used = bank.k_ff
        self.i_pos = self.i_neg = self.i_park = 0j
        self.limit = Limit()
        self.vlim_before = 0.0
        self.vn_share = 0.0
        self.damp_share = 0.0
        self.vlim_pos = 0.0
        self.cut = Cut()
        self.ref_used = 0j

    def commit(self, bank):
        self.bank = bank
        self.sync.bank = bank

    def tick(self, vc, ig, ic, vdc):
        """One tick from the sampled channels; returns the applied alpha-beta voltage."""
        b = self.bank

        # move the references of the last outer tick at the apex
        if self.refs_next is not None:
            self.refs = self.refs_next
            self.refs_next = None

        # keep v+dq, |v-dq| and the filtered i+ of the previous tick for the cut
        v_source = self.sync.vp - b.z_grid * self.f_pos
        vn_before = abs(self.sync.vn)

        # run imb_sync
        park, modulation_next, omega = self.sync.tick(clarke(vc))
        vp, vn = self.sync.vp, self.sync.vn

        # transform the grid current and decouple the sequences
        i_ab = clarke(ig)
        rot = np.exp(-1j * TURN * park)
        i_pos = i_ab * rot - self.f_neg * rot * rot
        i_neg = i_ab * np.conj(rot) - self.f_pos * np.conj(rot * rot)

        # form the damping term without its fundamental
        damp = b.k_d * (i_ab - clarke(ic) + 1j * b.c_f * omega
                        * (self.sync.pos_ab - self.sync.neg_ab))

        # make the positive-sequence reference feasible
        refs = self.host_refs if self.host_refs is not None else self.refs
        ref_pos = complex(refs[0], refs[1])
        ref_neg = complex(refs[2], refs[3])
        vlim_cut = self.limit.tick(self.vlim_before, vn_before, self.damp_share, b, self.run)
        imax = q_value(b.outer_bank[6]) if b.outer_bank else 1.0
        self.cut = feasible_reference(ref_pos, ref_neg, v_source, vlim_cut, imax, b,
                                      self.ref_used, self.cut.lagged, self.run)
        ref_pos = self.cut.reference
        self.ref_used = ref_pos

        # form the errors
        e_pos = ref_pos - i_pos
        e_neg = ref_neg - i_neg
        p_neg = ref_neg - self.f_neg

        # move the integrators by a k_ff change
        if b.k_ff != self.k_ff_used:
            self.x_pos += (self.k_ff_used - b.k_ff) * vp
            self.x_neg += (self.k_ff_used - b.k_ff) * vn
        self.k_ff_used = b.k_ff

        # integrate, or preset while the gates are off
        if not self.run:
            self.x_pos = (1 - b.k_ff) * vp
            self.x_neg = (1 - b.k_ff) * vn
        else:
            self.x_pos = clamp(self.x_pos + b.ki_ts * e_pos + b.k_track * self.track, b.int_max)
            if not self.backstop:
                self.x_neg = clamp(self.x_neg + b.ki_ts_n * e_neg, b.int_max)

        # form both outputs and step the DDSRF filters
        w = omega * b.x_dec
        v_pos = clamp(b.kp * e_pos + self.x_pos + b.k_ff * vp + 1j * w * i_pos, b.out_max)
        v_neg = clamp(b.kp_n * p_neg + self.x_neg + b.k_ff * vn - 1j * w * self.f_neg, b.out_max)
        self.f_pos += b.k_lpf * (i_pos - self.f_pos)
        self.f_neg += b.k_lpf * (i_neg - self.f_neg)

        # share VLIM and limit the positive vector towards the anchor, as imb_mod does
        vlim = b.k_lim * vdc
        rot_m = np.exp(1j * TURN * self.modulation)
        requested = v_pos * rot_m + v_neg * np.conj(rot_m) + damp
        self.vn_share = abs(v_neg - b.kp_n * p_neg)
        self.damp_share = abs(damp)
        self.vlim_pos = max(0.0, vlim - self.vn_share - self.damp_share)
        self.vlim_before = vlim
        v_pos_limited = limit_anchor(v_pos, self.vlim_pos, self.cut.anchor)

        # apply the radial backstop and return the per-axis differences
        applied = v_pos_limited * rot_m + v_neg * np.conj(rot_m) + damp
        self.backstop = abs(applied) > vlim
        if self.backstop:
            applied *= vlim / abs(applied)
        self.limited = self.backstop or v_pos_limited != v_pos
        self.track = (applied - requested) * np.conj(rot_m)

        self.modulation = modulation_next
        self.i_pos, self.i_neg, self.i_park = i_pos, i_neg, i_ab * rot
        return applied

    def outer_tick(self, vdc, tripped=False):
        s = self.sync
        inputs = OuterInputs(vp=vdc / 2, vn=vdc / 2, vp_mag=abs(s.vp), vn_mag=abs(s.vn),
                             vn_d=s.vn.real, vn_q=s.vn.imag, run=int(self.run),
                             tripped=int(tripped), cfg=self.bank.outer_cfg,
                             bank=self.bank.outer_bank, cut_d=self.cut.size.real,
                             cut_q=self.cut.size.imag, i_floor=self.bank.i_floor,
                             i_neg_meas=abs(self.f_neg))
        self.refs_next, self.i_neg_ref = self.outer.tick(inputs)


class Stage:
    """Plant and control law closed tick by tick with the design's delay.

    The voltage computed from the sample of tick k is applied over the whole
    of tick k+1, and imb_mod turns it with the modulation angle of the middle
    of that tick, so the delay is 1.5 ticks as in the chip.
    """

    def __init__(self, bank, grid, vdc=None):
        self.bank = bank
        self.plant = Plant(grid)
        self.control = Control(bank)
        self.plant.set_source()
        if vdc is not None:
            self.plant.vdc = vdc
        self.plant.settle()
        self.u_next = 0j
        self.tick_index = 0
        self.tripped = ""
        self.rows = []
        self.pending = None

    def start_locked(self, ticks=400):
        """Start the DSOGI and the PLL on the grid, then run with the gates off."""
        sync = self.control.sync
        vc = self.plant.x[1]
        before = vc * np.exp(-1j * OMEGA_BASE * TS)
        sync.u_prev = np.array([before.real, before.imag])
        sync.x1 = np.array([before.real, before.imag])
        sync.x2 = np.array([before.imag, -before.real])
        sync.theta = math.atan2(vc.imag, vc.real) / TURN
        self.run(ticks)

    def commit(self, **changes):
        """Swap in bank changes at the next apex."""
        self.pending = replace(self.control.bank, **changes)

    def set_gates(self, on):
        self.control.run = on
        self.plant.gates = on

    def trip(self, reason):
        self.tripped = f"{reason} at tick {self.tick_index}"
        self.set_gates(False)

    def tick(self):
        plant, control = self.plant, self.control
        if self.pending is not None:
            control.commit(self.pending)
            self.bank = self.pending
            self.pending = None
        vc, ig, ic = plant.sample()
        vdc = plant.vdc / V_BASE

        # trip on a saturated channel, loss of sync or the supervisor
        if control.run and not self.tripped:
            if max(abs(v) for v in ig + ic) > SAT_CURRENT:
                self.trip("modulator saturation (current)")
            elif max(abs(v) for v in vc) > SAT_VOLTAGE or vdc / 2 > SAT_VOLTAGE:
                self.trip("modulator saturation (voltage)")
            elif control.sync.loss:
                self.trip("loss of sync")
            elif control.outer.s.state == TRIP:
                self.trip("supervisor TRIP")

        # compute this tick, and the outer loop every fourth tick
        u = control.tick(vc, ig, ic, vdc)
        if self.tick_index % 4 == 0:
            control.outer_tick(vdc, tripped=bool(self.tripped))

        # record, then apply the voltage of the previous tick
        refs = control.host_refs if control.host_refs is not None else control.refs
        self.rows.append(dict(
            t=plant.t, i_ab=plant.x[2], i_zero=plant.x0[2].real, vdc=plant.vdc,
            state=control.outer.s.state, limited=control.limited, ref=complex(refs[0], refs[1]),
            i_pll=control.i_park, vp=control.sync.vp, vc=plant.x[1], run=control.run, cut=control.cut,
            backstop=control.backstop, vlim_pos=control.vlim_pos, vlim=control.vlim_before,
            shares=control.vn_share + control.damp_share))
        plant.step(self.u_next)
        self.u_next = u
        self.tick_index += 1

    def run(self, ticks, each=None):
        for _ in range(ticks):
            if each is not None:
                each(self)
            self.tick()
