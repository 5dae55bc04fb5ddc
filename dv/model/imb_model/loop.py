"""Floating-point current loop and LCL plant"""
import math
from dataclasses import dataclass, replace

import numpy as np
from scipy import linalg, signal

F_BASE = 50.0
OMEGA_BASE = 2 * math.pi * F_BASE
V_LL = 690.0
S_BASE = 1.0e6
V_BASE = V_LL * math.sqrt(2.0 / 3.0)
I_BASE = S_BASE / (1.5 * V_BASE)
Z_BASE = V_BASE / I_BASE
TS = 62.5e-6


@dataclass
class PlantParams:
    """LCL filter and Thevenin grid, reactances in per unit at 50 Hz."""

    l1: float = 0.10
    cf: float = 0.05
    l2: float = 0.04
    r1: float = 0.0
    r2: float = 0.0
    scr: float = 6.0
    x_over_r: float = 10.0

    @property
    def grid_x(self):
        if math.isinf(self.scr):
            return 0.0
        return (1.0 / self.scr) * self.x_over_r / math.hypot(1.0, self.x_over_r)

    @property
    def grid_r(self):
        if math.isinf(self.scr):
            return 0.0
        return (1.0 / self.scr) / math.hypot(1.0, self.x_over_r)

    def resonance_hz(self):
        l2 = self.l2 + self.grid_x
        return F_BASE * math.sqrt((self.l1 + l2) / (self.l1 * l2 * self.cf))


@dataclass
class LoopGains:
    """Current controller gains in per unit (volt per ampere)."""

    kp: float
    ki_ts: float
    kd: float
    l_dec: float = 0.14
    k_ff: float = 1.0
    feedforward: str = "dsogi"
    sogi_k: float = math.sqrt(2.0)
    k_track: float = 0.5
    v_limit: float = math.inf


@dataclass
class StepResult:
    time: np.ndarray
    id_cont: np.ndarray
    iq_cont: np.ndarray
    id_sampled: np.ndarray
    step: float
    overshoot: float
    rise_time: float
    settle_time: float
    cross_peak: float


class LclPlant:
    """Complex (alpha-beta) LCL plant, states i1, vc, i2, stepped exactly per interval."""

    def __init__(self, params, substeps=8, ts=TS):
        self.params = params
        self.substeps = substeps
        self.ts = ts
        l2 = params.l2 + params.grid_x
        r2 = params.r2 + params.grid_r
        w = OMEGA_BASE
        self.a = np.array([
            [-w * params.r1 / params.l1, -w / params.l1, 0.0],
            [w / params.cf, 0.0, -w / params.cf],
            [0.0, w / l2, -w * r2 / l2],
        ], dtype=complex)
        self.b = np.array([w / params.l1, 0.0, 0.0], dtype=complex)
        self.g = np.array([0.0, 0.0, -w / l2], dtype=complex)
        self.l2_total = l2
        self.r2_total = r2

        # discretise with a rotating grid source in the augmented matrix
        h = ts / substeps
        aug = np.zeros((5, 5), dtype=complex)
        aug[:3, :3] = self.a
        aug[:3, 3] = self.b
        aug[:3, 4] = self.g
        aug[4, 4] = 1j * w
        phi = linalg.expm(aug * h)
        self.phi = phi[:3, :3]
        self.gamma = phi[:3, 3]
        self.psi = phi[:3, 4]
        self.h = h

    def pcc_voltage(self, state, source):
        """Voltage at the point of connection, between L2 and the grid impedance."""
        params = self.params
        if math.isinf(params.scr):
            return source
        lg = params.grid_x
        di2 = (state[1] - self.r2_total * state[2] - source) / self.l2_total
        return source + params.grid_r * state[2] + lg * di2

    def step(self, state, u, source):
        """Advance one substep with constant u; source is the grid EMF at the start."""
        return self.phi @ state + self.gamma * u + self.psi * source


class Dsogi:
    """Positive-sequence extraction by a dual SOGI, discretised by the bilinear rule."""

    def __init__(self, k=math.sqrt(2.0), omega=OMEGA_BASE, ts=TS):
        den = [1.0, k * omega, omega * omega]
        a, b, c, d = signal.tf2ss([k * omega, 0.0], den)
        _, _, c_q, d_q = signal.tf2ss([k * omega * omega], den)

        # both outputs share the state of the same denominator
        discrete = signal.cont2discrete((a, b, np.vstack([c, c_q]), np.vstack([d, d_q])), ts,
                                        method="bilinear")
        self.ad, self.bd, self.cd, self.dd = (np.asarray(m) for m in discrete[:4])
        self.x_alpha = np.zeros(2)
        self.x_beta = np.zeros(2)

    def update(self, v):
        out_alpha = self.cd @ self.x_alpha + self.dd[:, 0] * v.real
        out_beta = self.cd @ self.x_beta + self.dd[:, 0] * v.imag
        self.x_alpha = self.ad @ self.x_alpha + self.bd[:, 0] * v.real
        self.x_beta = self.ad @ self.x_beta + self.bd[:, 0] * v.imag
        d_alpha, q_alpha = out_alpha
        d_beta, q_beta = out_beta
        return complex(0.5 * (d_alpha - q_beta), 0.5 * (q_alpha + d_beta))


class ClosedLoop:
    """Plant and current controller stepped tick by tick in alpha-beta.

    The duty computed from the sample at tick k is applied from tick k+1 for one
    tick, and the modulation angle is advanced by 1.5 omega Ts to match.
    """

    def __init__(self, params, gains, substeps=8, mod_advance=1.5, ts=TS):
        self.params = params
        self.gains = gains
        self.plant = LclPlant(params, substeps=substeps, ts=ts)
        self.mod_advance = mod_advance
        self.ts = ts
        self.dsogi = Dsogi(gains.sogi_k, ts=ts) if gains.feedforward == "dsogi" else None
        self.state = np.zeros(3, dtype=complex)
        self.integ = 0j
        self.u_next = 0j
        self.scale = 1.0
        self.v_before = 0j

    # pack the whole loop state as one complex vector
    def pack(self):
        parts = [self.state, [self.integ, self.u_next]]
        if self.dsogi is not None:
            parts.append(self.dsogi.x_alpha + 1j * self.dsogi.x_beta)
        return np.concatenate([np.asarray(p, dtype=complex) for p in parts])

    def unpack(self, vector):
        self.state = np.array(vector[:3], dtype=complex)
        self.integ = complex(vector[3])
        self.u_next = complex(vector[4])
        if self.dsogi is not None:
            self.dsogi.x_alpha = np.real(vector[5:7]).copy()
            self.dsogi.x_beta = np.imag(vector[5:7]).copy()

    def control(self, i_ref, v_pcc, theta):
        gains = self.gains
        i1, _, i2 = self.state
        rot = np.exp(-1j * theta)
        i_dq = i2 * rot
        if self.dsogi is not None:
            v_ff = self.dsogi.update(v_pcc) * rot
        elif gains.feedforward == "sample":
            v_ff = v_pcc * rot
        else:
            v_ff = 0j
        error = i_ref - i_dq

        # integrate with back-calculation against the scale of the last tick
        tracking = (self.scale - 1.0) * self.v_before
        self.integ += gains.ki_ts * error + gains.k_track * tracking
        v_dq = gains.kp * error + self.integ + 1j * gains.l_dec * i_dq + gains.k_ff * v_ff
        angle = theta + self.mod_advance * OMEGA_BASE * self.ts
        v_ab = v_dq * np.exp(1j * angle) - gains.kd * (i1 - i2)

        # limit the whole vector and keep its angle, as imb_mod does
        self.v_before = v_dq
        self.scale = min(1.0, gains.v_limit / abs(v_ab)) if abs(v_ab) > 0.0 else 1.0
        return v_ab * self.scale

    def tick(self, tick, i_ref, amplitude=1.0, observe=None):
        theta = OMEGA_BASE * self.ts * tick
        source = amplitude * np.exp(1j * theta)
        v_pcc = self.plant.pcc_voltage(self.state, source)
        u_new = self.control(i_ref, v_pcc, theta)
        u = self.u_next
        self.u_next = u_new
        for sub in range(self.plant.substeps):
            t = (tick + sub / self.plant.substeps) * self.ts
            if observe is not None:
                observe(t, self.state)
            self.state = self.plant.step(self.state, u, amplitude * np.exp(1j * OMEGA_BASE * t))

    def affine_map(self, i_ref=0j, amplitude=1.0):
        """One-tick map x -> M x + c of the loop state in the grid frame."""
        size = len(self.pack())

        # the integrator already lives in the grid frame, every other state in alpha-beta
        rot = np.full(size, np.exp(-1j * OMEGA_BASE * self.ts))
        rot[3] = 1.0
        matrix = np.zeros((size, size), dtype=complex)
        for column in range(size):
            unit = np.zeros(size, dtype=complex)
            unit[column] = 1.0
            self.unpack(unit)
            self.tick(0, 0j, amplitude=0.0)
            matrix[:, column] = rot * self.pack()
        self.unpack(np.zeros(size, dtype=complex))
        self.tick(0, i_ref, amplitude=amplitude)
        offset = rot * self.pack()
        return matrix, offset

    def settle(self, i_ref=0j, amplitude=1.0):
        """Put the loop in its steady state for a constant reference."""
        matrix, offset = self.affine_map(i_ref, amplitude)
        self.unpack(np.linalg.solve(np.eye(len(offset)) - matrix, offset))


def simulate_step(params, gains, step=0.5, q_ref=0.0, ticks=400, step_tick=16,
                  substeps=8, mod_advance=1.5):
    """Grid-current d-axis step in an ideal grid frame."""
    loop = ClosedLoop(params, gains, substeps=substeps, mod_advance=mod_advance)

    # start from the settled loop at the initial reference
    loop.settle(complex(0.0, q_ref))

    times, ids, iqs, samples = [], [], [], []

    def observe(t, state):
        i_dq = state[2] * np.exp(-1j * OMEGA_BASE * t)
        times.append(t)
        ids.append(i_dq.real)
        iqs.append(i_dq.imag)

    for tick in range(ticks):
        i_ref = complex(step if tick >= step_tick else 0.0, q_ref)
        samples.append((loop.state[2] * np.exp(-1j * OMEGA_BASE * TS * tick)).real)
        loop.tick(tick, i_ref, observe=observe)

    return measure_step(np.array(times), np.array(ids), np.array(iqs), np.array(samples),
                        step, step_tick * TS, q_ref)


def measure_step(times, ids, iqs, samples, step, t_step, q_ref):
    after = times >= t_step
    before = ids[~after][-40:].mean()
    response = (ids[after] - before) / step
    overshoot = max(0.0, float(response.max()) - 1.0)
    t_after = times[after] - t_step
    reached = np.nonzero(response >= 0.9)[0]
    rise = float(t_after[reached[0]]) if len(reached) else math.inf
    outside = np.nonzero(np.abs(response - 1.0) > 0.02)[0]
    settle = float(t_after[outside[-1]]) if len(outside) else 0.0
    cross = float(np.max(np.abs(iqs[after] - q_ref))) / abs(step)
    return StepResult(times, ids, iqs, samples, step, overshoot, rise, settle, cross)


def simulate_sag(params, gains, retained=0.5, i_ref=0.5 + 0j, ticks=320, sag_tick=16,
                 substeps=4):
    """Balanced sag of the grid EMF. Returns the peak current deviation in per unit."""
    loop = ClosedLoop(params, gains, substeps=substeps)
    loop.settle(i_ref)
    worst = 0.0

    def observe(t, state):
        nonlocal worst
        i_dq = state[2] * np.exp(-1j * OMEGA_BASE * t)
        worst = max(worst, abs(i_dq - i_ref))

    for tick in range(ticks):
        loop.tick(tick, i_ref, amplitude=retained if tick >= sag_tick else 1.0,
                  observe=observe if tick >= sag_tick else None)
    return worst


@dataclass
class RecoveryResult:
    limited_ticks: int
    release_value: float
    overshoot: float
    settle_ticks: float


def simulate_recovery(params, gains, i_ref=-0.8j, v_limit=1.05, hold=100, ticks=300,
                      substeps=4):
    """Reactive reference held at the vector limit, then the limit raised.

    Returns the ticks at the limit, the q-axis grid current at the release,
    the overshoot past the reference after the release as a fraction of the
    step from the release value, and the ticks until the error stays within
    20 % of that step (infinite when it is still outside at the end).
    """
    loop = ClosedLoop(params, replace(gains, v_limit=math.inf), substeps=substeps)
    loop.settle(0j)
    loop.gains = replace(gains, v_limit=v_limit)
    limited = 0
    for tick in range(hold):
        loop.tick(tick, i_ref)
        limited += loop.scale < 1.0
    loop.gains = replace(gains, v_limit=math.inf)
    start = (loop.state[2] * np.exp(-1j * OMEGA_BASE * TS * hold)).imag
    step = i_ref.imag - start
    seen = []
    for tick in range(hold, hold + ticks):
        loop.tick(tick, i_ref)
        seen.append((loop.state[2] * np.exp(-1j * OMEGA_BASE * TS * (tick + 1))).imag)
    seen = np.array(seen)
    past = (seen - i_ref.imag) * np.sign(step)
    overshoot = max(0.0, float(past.max())) / abs(step) if step else 0.0
    outside = np.nonzero(np.abs(seen - i_ref.imag) > 0.2 * abs(step))[0]
    settle = float(outside[-1] + 1) if len(outside) else 0.0
    if len(outside) and outside[-1] == len(seen) - 1:
        settle = math.inf
    return RecoveryResult(int(limited), float(start), overshoot, settle)


class CutLoop(ClosedLoop):
    """The current loop with the feasible-reference rule of imb_cc in front of it.

    The feedforward and the rule see the filter-capacitor voltage through the
    DSOGI, as imb_sync gives it, and the rule takes the source voltage
    v_s = v+dq(k-1) - Z_g f+(k-1) with f+ the first-order filter of the grid
    current. The reference in use follows the cut through the lag. The PLL is
    ideal and the vector limit is left out, so the map is smooth wherever the
    cut acts.
    """

    def __init__(self, params, gains, vlim, lag, z_f, z_g=0j, k_lpf=0x70F / 2.0**17, **kwargs):
        super().__init__(params, gains, **kwargs)
        self.vlim = vlim
        self.lag = lag
        self.z_f = z_f
        self.z_g = z_g
        self.k_lpf = k_lpf
        self.used = 0j
        self.v_before = 0j
        self.v_seen = 0j
        self.f_pos = 0j

    def pack(self):
        return np.concatenate([super().pack(), [self.used, self.v_seen, self.f_pos]])

    def unpack(self, vector):
        super().unpack(vector[:-3])
        self.used, self.v_seen, self.f_pos = (complex(v) for v in vector[-3:])

    def cut(self, i_ref):
        """Reference in use of this tick from the previous tick's quantities."""
        impedance = self.z_f + self.z_g
        v_source = self.v_seen - self.z_g * self.f_pos
        v_star = v_source + impedance * i_ref
        target = i_ref
        if abs(v_star) > self.vlim:
            target = (self.vlim / abs(v_star) * v_star - v_source) / impedance
        return self.used + self.lag * (target - self.used)

    def control(self, i_ref, v_pcc, theta):
        gains = self.gains
        i1, vc, i2 = self.state
        rot = np.exp(-1j * theta)
        i_dq = i2 * rot
        self.used = self.cut(i_ref)

        # run the PI on the reference in use, feeding forward the filter voltage
        v_ff = self.dsogi.update(vc) * rot
        error = self.used - i_dq
        self.integ += gains.ki_ts * error
        v_dq = gains.kp * error + self.integ + 1j * gains.l_dec * i_dq + gains.k_ff * v_ff
        angle = theta + self.mod_advance * OMEGA_BASE * self.ts

        # keep v+dq and the filtered current for the next tick
        self.v_seen = v_ff
        self.f_pos += self.k_lpf * (i_dq - self.f_pos)
        return v_dq * np.exp(1j * angle) - gains.kd * (i1 - i2)

    def step_map(self, vector, i_ref, amplitude=1.0):
        """One tick from a state in the grid frame, back in the grid frame."""
        self.unpack(vector)
        self.tick(0, i_ref, amplitude=amplitude)
        rotate = np.full(len(vector), np.exp(-1j * OMEGA_BASE * self.ts))
        rotate[3] = 1.0
        rotate[-3:] = 1.0
        return rotate * self.pack()


def real_jacobian(function, vector, step=1e-7):
    """Jacobian of a map of complex vectors in real coordinates (real parts first)."""
    size = len(vector)
    base = function(vector)
    matrix = np.zeros((2 * size, 2 * size))
    for column in range(2 * size):
        delta = np.zeros(size, dtype=complex)
        delta[column % size] = step if column < size else 1j * step
        change = (function(vector + delta) - base) / step
        matrix[:, column] = np.concatenate([change.real, change.imag])
    return matrix


def cut_fixed_point(loop, i_ref, amplitude=1.0, iterations=40):
    """Fixed point of the loop with the cut acting, by Newton steps on the tick map."""
    size = len(loop.pack())
    vector = np.zeros(size, dtype=complex)
    vector[-3] = i_ref
    for _ in range(iterations):
        residual = loop.step_map(vector, i_ref, amplitude) - vector
        if np.max(np.abs(residual)) < 1e-11:
            break
        jacobian = real_jacobian(lambda v: loop.step_map(v, i_ref, amplitude), vector)
        move = np.linalg.solve(jacobian - np.eye(2 * size),
                               -np.concatenate([residual.real, residual.imag]))
        vector = vector + move[:size] + 1j * move[size:]
    return vector


@dataclass
class CutLoopResult:
    radius: float
    mode_radius: float
    settle_ticks: int
    current: complex


def cut_response(params, gains, vlim, lag, z_f, z_g=0j, i_ref=0.8 - 0.5j, step=0.01, ticks=2000):
    """How the rule converges around its fixed point with the cut acting.

    Gives the largest pole radius of the linearised loop, the largest radius
    of the oscillating modes in which the reference in use takes part (at
    least 0.3 of the eigenvector), and the ticks after a step of ``step`` pu
    in the grid source until the grid current stays within 2 % of its change.
    """
    loop = CutLoop(params, replace(gains, feedforward="dsogi"), vlim, lag, z_f, z_g, substeps=4)
    before = cut_fixed_point(loop, i_ref)
    jacobian = real_jacobian(lambda v: loop.step_map(v, i_ref), before)
    values, vectors = np.linalg.eig(jacobian)
    size = len(before)
    used = np.hypot(np.abs(vectors[size - 3]), np.abs(vectors[2 * size - 3]))
    modes = [abs(v) for v, share in zip(values, used) if share >= 0.3 and abs(np.angle(v)) > 1e-3]

    # step the source and follow the grid current in the grid frame
    after = cut_fixed_point(loop, i_ref, 1.0 + step)
    change = abs(after[2] - before[2])
    vector, last = before, 0
    for tick in range(ticks):
        vector = loop.step_map(vector, i_ref, 1.0 + step)
        if abs(vector[2] - after[2]) > 0.02 * change:
            last = tick + 1
    return CutLoopResult(float(np.max(np.abs(values))), max(modes, default=0.0), last,
                         complex(after[-3]))
