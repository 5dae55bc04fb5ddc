"""Dual-sequence current controller in real numbers"""
import math

Q_ONE = float(1 << 20)
COEF_ONE = float(1 << 14)
TRIG_ONE = float(1 << 16)
KI_ONE = float(1 << 18)
LPF_ONE = float(1 << 17)
SQRT3 = math.sqrt(3.0)

# registers of the integer model that the check reads, from doc/cc.rst
DECOUPLED = (17, 18, 35, 36)
INTEGRATORS = (28, 29, 41, 27)
OUTPUTS = (30, 31, 32, 33)
FILTERS = (37, 38, 39, 40)
DAMPING = (21, 22)
BASES = (12, 13)


def signed(word, width=32):
    word &= (1 << width) - 1
    return word - (1 << width) if word >> (width - 1) else word


def q_value(word):
    return signed(word) / Q_ONE


def coef(word, scale=COEF_ONE):
    return signed(word, 18) / scale


def clamp(value, limit):
    return max(-limit, min(limit, value))


class CcFloat:
    """One tick of imb_cc from the equations of its Controller section."""

    def tick(self, raw, norm, bank, trig, omega, vp_dq, vn_dq, refs, feedback, run, before,
             flags, flags_before, k_ff_before=None, v_ab=(0.0, 0.0, 0.0, 0.0)):
        """Returns the damping term, decoupled currents, integrators, outputs, bases and filters.

        feedback is (dv_d, dv_q, sat, backstop) as taken in this tick, so all
        zero after a stopped tick. before holds the register words of the
        previous tick, flags the engine flags of this tick and flags_before
        those of the previous tick. k_ff_before is the k_ff word of the
        previous tick, None after reset. v_ab holds v+ alpha, v+ beta, v- alpha
        and v- beta of imb_sync in pu.
        """
        shift, mant = (norm >> 27) & 0x1F, (norm >> 9) & 0x3FFFF
        currents = []
        for channel in range(6):
            normalised = signed(raw[3 + channel], 26) * mant / 2.0 ** shift / Q_ONE
            currents.append((normalised - q_value(bank[2 * channel]))
                            * coef(bank[2 * channel + 1]))

        # Clarke, damping and Park of both frames
        def clarke(a, b, c):
            return (2 * a - b - c) / 3, (b - c) / SQRT3

        grid = clarke(*currents[:3])
        converter = clarke(*currents[3:])
        w = omega / Q_ONE
        c_f = coef(bank[28], KI_ONE)
        vp_alpha, vp_beta, vn_alpha, vn_beta = v_ab
        fundamental = (-w * c_f * (vp_beta - vn_beta), w * c_f * (vp_alpha - vn_alpha))
        damping = tuple(coef(bank[16]) * (g - c + f)
                        for g, c, f in zip(grid, converter, fundamental))
        cos, sin = trig[0] / TRIG_ONE, trig[1] / TRIG_ONE
        alpha, beta = grid
        id_p, iq_p = alpha * cos + beta * sin, beta * cos - alpha * sin
        id_n, iq_n = alpha * cos - beta * sin, alpha * sin + beta * cos

        # DDSRF decoupling with the filters of the previous tick
        s2, c2 = 2 * sin * cos, 1 - 2 * sin * sin
        fd_p, fq_p, fd_n, fq_n = (q_value(before[index]) for index in FILTERS)
        id_p, iq_p = id_p - c2 * fd_n - s2 * fq_n, iq_p + s2 * fd_n - c2 * fq_n
        id_n, iq_n = id_n - c2 * fd_p + s2 * fq_p, iq_n - s2 * fd_p - c2 * fq_p
        decoupled = (id_p, iq_p, id_n, iq_n)

        # errors, preset or gain move, and integrators
        errors = [ref - value for ref, value in zip(refs, decoupled)]
        dv_d, dv_q, saturated, backstop = feedback
        tracking = (q_value(dv_d), q_value(dv_q), 0.0, 0.0)
        voltages = tuple(vp_dq) + tuple(vn_dq)
        gains = (coef(bank[13], KI_ONE),) * 2 + (coef(bank[22], KI_ONE),) * 2
        k_ff = coef(bank[15])
        k_ff_old = k_ff if k_ff_before is None else coef(k_ff_before)
        int_max = q_value(bank[17])
        integrators = []
        for axis in range(4):
            error_flag, output_flag = ((0, 2), (1, 3), (4, 6), (5, 7))[axis]
            held = saturated and flags[error_flag] == flags_before[output_flag]
            if axis >= 2:
                held = held or backstop
            if not run:
                integrators.append(clamp((1 - k_ff) * voltages[axis], int_max))
                continue
            moved = clamp(q_value(before[INTEGRATORS[axis]])
                          + (k_ff_old - k_ff) * voltages[axis], int_max)
            if held:
                integrators.append(moved)
            else:
                integrators.append(clamp(moved + gains[axis] * errors[axis]
                                         + coef(bank[27]) * tracking[axis], int_max))

        # outputs of both frames
        kp, kp_n, k_ff, x_dec = (coef(bank[index]) for index in (12, 21, 15, 14))
        out_max = q_value(bank[18])
        bases = (
            clamp(integrators[2] + k_ff * vn_dq[0] + x_dec * w * fq_n, out_max),
            clamp(integrators[3] + k_ff * vn_dq[1] - x_dec * w * fd_n, out_max),
        )
        outputs = (
            clamp(kp * errors[0] + integrators[0] + k_ff * vp_dq[0] - x_dec * w * iq_p, out_max),
            clamp(kp * errors[1] + integrators[1] + k_ff * vp_dq[1] + x_dec * w * id_p, out_max),
            clamp(kp_n * (refs[2] - fd_n) + integrators[2] + k_ff * vn_dq[0] + x_dec * w * fq_n,
                  out_max),
            clamp(kp_n * (refs[3] - fq_n) + integrators[3] + k_ff * vn_dq[1] - x_dec * w * fd_n,
                  out_max),
        )

        # DDSRF filters
        keep, gain = coef(bank[26], LPF_ONE), coef(bank[25], LPF_ONE)
        filters = tuple(keep * q_value(before[index]) + gain * value
                        for index, value in zip(FILTERS, decoupled))
        return {DAMPING: damping, DECOUPLED: decoupled, INTEGRATORS: tuple(integrators),
                OUTPUTS: outputs, BASES: bases, FILTERS: filters}


class CcCheck:
    """Replays every tick of the integer model through CcFloat.

    The float starts from the register words that the integer model left in
    the previous tick and reads the same inputs, so each difference is the
    fixed-point error of one tick, taken relative to the value where it
    exceeds 1 pu. The ticks after a raw word outside the modulator range are
    left out, as in ErrorBound.
    """

    GROUPS = {DAMPING: "damping term", DECOUPLED: "decoupled currents",
              INTEGRATORS: "integrators", OUTPUTS: "voltage references",
              BASES: "negative bases", FILTERS: "DDSRF filters"}

    EVENTS = ("integrators preset, run low", "first tick with run high",
              "k_ff changed with run high", "k_ff changed with run low")

    def __init__(self):
        self.cc = CcFloat()
        self.worst = dict.fromkeys(self.GROUPS, 0.0)
        self.where = dict.fromkeys(self.GROUPS, "")
        self.events = dict.fromkeys(self.EVENTS, 0)
        self.ticks = 0
        self.new_run()

    def feedback(self, model):
        """Modulator feedback of the previous tick, taken only after a running tick."""
        mod = model.mod
        if not self.run_before:
            return 0, 0, 0, 0
        return mod.dv_d_cur, mod.dv_q_cur, mod.sat_cur, mod.backstop_cur

    def count(self, tick):
        run = tick.run & 1
        changed = coef(tick.banks["cc"][15]) != coef(self.k_ff_before)
        if not run:
            self.events["integrators preset, run low"] += 1
        elif not self.run_before:
            self.events["first tick with run high"] += 1
        if changed:
            self.events["k_ff changed with run high" if run else "k_ff changed with run low"] += 1

    SETTLE_TICKS = 300

    def new_run(self):
        self.before = None
        self.flags_before = None
        self.k_ff_before = None
        self.run_before = 0
        self.settling = 0

    def __call__(self, tick, model, out):
        words = out.regs["cc"]
        flag_word = out.flags["cc"]
        flags = [(flag_word >> bit) & 1 for bit in range(8)]

        # leave out the ticks after a raw word outside the modulator range
        cube = (tick.norm & 0x1FF) ** 3
        if any(abs(signed(raw, 26)) > cube for raw in tick.raw):
            self.settling = self.SETTLE_TICKS
        elif self.settling:
            self.settling -= 1
        elif self.before is not None:
            self.compare(tick, model, out, words, flags)
        self.before = words
        self.flags_before = flags
        self.k_ff_before = tick.banks["cc"][15]
        self.run_before = tick.run & 1

    def compare(self, tick, model, out, words, flags):
        cc = model.cc
        sync = model.sync
        if cc.host_ref_r:
            refs = [q_value(tick.banks["cc"][word]) for word in cc.HOST_REF_WORDS]
        else:
            refs = [q_value(word) for word in out.outer_exp[:4]]
        expected = self.cc.tick(
            raw=tick.raw, norm=tick.norm, bank=tick.banks["cc"],
            trig=(sync.cos_cur, sync.sin_cur), omega=sync.omega_cur,
            vp_dq=(q_value(sync.regs[27]), q_value(sync.regs[28])),
            vn_dq=(q_value(sync.regs[29]), q_value(sync.regs[30])), refs=refs,
            feedback=self.feedback(model), run=tick.run & 1, before=self.before, flags=flags,
            flags_before=self.flags_before, k_ff_before=self.k_ff_before,
            v_ab=tuple(q_value(word) for word in sync.v_ab()))
        self.count(tick)
        for group, values in expected.items():
            for index, value in zip(group, values):
                error = abs(value - q_value(words[index])) / max(1.0, abs(value))
                if error > self.worst[group]:
                    self.worst[group] = error
                    self.where[group] = f"tick {tick.number} r{index}"
        self.ticks += 1
