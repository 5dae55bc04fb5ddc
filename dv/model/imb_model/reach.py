"""Reach of the plant in the link-step cases"""
import argparse
import math
import os
import sys
import time
from dataclasses import replace
from pathlib import Path

# Keep BLAS to one thread. The matrices are small, and on a loaded machine
# a thread pool makes each product about a hundred times slower.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402
from scipy.optimize import minimize  # noqa: E402

from .loop import OMEGA_BASE, TS
from . import ride_cases as rc
from .ride import V_BASE, Grid, reset_bank

# The current that a test judges comes from the rule calculator, which is
# typed in from the documents and shares no code with the models.
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import rule_calc  # noqa: E402


class Reach:
    """Best converter voltage of each tick for the current of the rule, from a saved plant state.

    The plant is linear in the converter voltage, so the states of every tick
    are a fixed free response plus one matrix times the voltages. A state is
    the mean of eight samples over its tick, as the testbench takes it. Each
    voltage is given in the frame of the filter voltage at the start, turning
    at the grid frequency, by its length, bounded by VLIM of its tick, and
    its angle. The distance from the target, in the frame of the filter
    voltage of its tick, is raised to the sixteenth power so that the search
    works on the largest distances.
    """

    POWER = 16
    SAMPLES = 8

    def __init__(self, plant, links, target, bound, bank, first):
        self.links = np.asarray(links, dtype=float)
        self.target = target
        self.bound = bound
        ticks = len(links)
        start = math.atan2(plant.x[1].imag, plant.x[1].real) - OMEGA_BASE * plant.t
        turn = np.exp(1j * (start + OMEGA_BASE * (plant.t + (np.arange(ticks) + 0.5) * TS)))

        # free response and the response of each tick's state to the voltage of tick 0
        fine = type(plant)(plant.grid, ts=TS / self.SAMPLES)
        free = np.zeros((ticks, 3), dtype=complex)
        gain = np.zeros((ticks, 3), dtype=complex)
        x = plant.x.copy()
        pulse = np.zeros(3, dtype=complex)
        for k in range(ticks):
            for n in range(self.SAMPLES):
                time_now = plant.t + (k + n / self.SAMPLES) * TS
                x = fine.phi @ x + fine.psi[1] * plant.e_pos * np.exp(1j * OMEGA_BASE * time_now)
                pulse = fine.phi @ pulse + (fine.gamma if k == 0 else 0.0)
                free[k] += x / self.SAMPLES
                gain[k] += pulse / self.SAMPLES
        self.free = free
        self.response = {}
        for state in (1, 2):
            matrix = np.zeros((ticks, ticks), dtype=complex)
            for k in range(ticks):
                matrix[k, :k + 1] = gain[k::-1, state] * turn[:k + 1]
            self.response[state] = matrix
        self.vlim = bank.k_lim * self.links / V_BASE
        self.weight = (np.arange(ticks) >= first).astype(float)

    def evaluate(self, v):
        """Distances from the target, the cost and its gradient by the real and imaginary parts of v."""
        vc = self.free[:, 1] + self.response[1] @ v
        ic = self.free[:, 2] + self.response[2] @ v
        magnitude = np.abs(vc)
        frame = np.conj(vc) / magnitude
        current = ic * frame
        error = current - self.target
        distance = np.maximum(np.abs(error), 1e-12)
        scaled = distance / self.bound
        cost = float(np.sum(self.weight * scaled**self.POWER))

        # chain rule through the current in the turning frame of vc
        factor = self.weight * self.POWER * scaled**(self.POWER - 1) / self.bound / distance
        g = factor * np.conj(error)
        on_current = g * frame
        on_voltage = (-1j * g * current).real / magnitude**2 * (-1j) * np.conj(vc)
        beta = on_current @ self.response[2] + on_voltage @ self.response[1]
        return distance, cost, beta.real - 1j * beta.imag

    def objective(self, values):
        """Root of the cost of the order of the power, so that the search sees its scale,
        and its gradient by the lengths and the angles."""
        ticks = len(self.links)
        turn = np.exp(1j * values[ticks:])
        _, cost, gradient = self.evaluate(values[:ticks] * turn)
        along = (gradient * np.conj(turn)).real
        across = values[:ticks] * (gradient * np.conj(1j * turn)).real
        root = max(cost, 1e-300) ** (1.0 / self.POWER)
        return root, np.concatenate([along, across]) * root / (self.POWER * max(cost, 1e-300))

    def search(self, start, iterations):
        ticks = len(self.links)
        length = np.minimum(abs(start), 0.99 * self.vlim)
        values = np.concatenate([length, np.full(ticks, np.angle(start))])
        bounds = [(0.0, limit) for limit in self.vlim] + [(None, None)] * ticks
        result = minimize(self.objective, values, jac=True, method="L-BFGS-B", bounds=bounds,
                          options={"maxiter": iterations})
        v = result.x[:ticks] * np.exp(1j * result.x[ticks:])
        return self.evaluate(v)[0], float(np.max(np.abs(v) - self.vlim))


def converter_voltage(plant, grid):
    """Converter voltage of the steady state, in the frame of the filter voltage."""
    vc = plant.x[1]
    return (vc + complex(grid.r1, grid.l1) * plant.x[0]) * np.conj(vc) / abs(vc)


def link_step(bank, grid, ticks):
    """State before the link step of top_cut_hold, and the link of every hold tick."""
    stage = rc.bring_up(bank, grid, vdc=rc.STEP_HOLD_FROM, settle=400, host_refs=(0.0, 0.0, 0.0, 0.0))
    rc.ramp_host(stage, bank, rc.STEP_HOLD_REF)
    return stage.plant, [rc.STEP_HOLD_TO] * ticks, rc.STEP_HOLD_REF, 0


def link_ramp(bank, grid, ticks):
    """State before the link ramp of top_cut_highgrid, the links of the ramp and the hold,
    and the ramp length."""
    stage = rc.bring_up(bank, grid, vdc=rc.STEP_HIGH_FROM, settle=400, host_refs=(0.0, 0.0, 0.0, 0.0))
    stage.plant.set_source((1.1, 1.1, 1.1))
    stage.run(800)
    rc.ramp_host(stage, bank, 1.0 + 0j)
    low = rc.STEP_HIGH_VLIM * V_BASE / bank.k_lim
    steps = int((rc.STEP_HIGH_FROM - low) / 2) + 1
    links = [rc.STEP_HIGH_FROM - (rc.STEP_HIGH_FROM - low) * min(k + 1, steps) / steps
             for k in range(steps + ticks)]
    return stage.plant, links, 1.0 + 0j, steps


# holds of the feasible-reference tests: SCR, grid source, Z_g scale, hold ticks, bound, stimulus
CASES = {
    "top_cut_hold": (6.0, 1.0, 1.0, 200, 0.05, link_step),
    "top_cut_highgrid": (6.0, 1.1, 1.0, 200, 0.05, link_ramp),
    "top_cut_zg_twice": (6.0, 1.0, 2.0, 200, 0.05, link_step),
    "top_cut_scr3_zg0": (3.0, 1.0, 0.0, 960, 0.1, link_step),
}


def check_plant(grid, bank):
    """Fail when the calculator and the model plant or limit differ."""
    pairs = ((rule_calc.L1, grid.l1), (rule_calc.R1, grid.r1), (rule_calc.CF, grid.cf),
             (rule_calc.L2, grid.l2), (rule_calc.R2, grid.r2), (rule_calc.X_OVER_R, grid.x_over_r),
             (rule_calc.K_LIM, bank.k_lim), (rule_calc.V_BASE, V_BASE),
             (rule_calc.X_DEC, bank.x_dec), (rule_calc.R_SS, bank.r_ss))
    if any(abs(doc - model) > 1e-4 * max(1.0, abs(doc)) for doc, model in pairs):
        raise SystemExit(f"the rule calculator and the model plant differ: {pairs}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", default=["top_cut_hold", "top_cut_highgrid"],
                        help=f"tests whose hold is searched, of {', '.join(CASES)}")
    parser.add_argument("--first", type=int, default=rc.STEP_HOLD_FIRST,
                        help="hold tick from which the distance counts (the tests judge from 80)")
    parser.add_argument("--earliest", action="store_true",
                        help="also find the first hold tick up to --first from which the bound can be kept")
    parser.add_argument("--damping", type=float, default=0.0,
                        help="damping share of VLIM' in pu, as a test takes it from its run")
    parser.add_argument("--iterations", type=int, default=2000)
    args = parser.parse_args()
    unknown = [name for name in args.cases if name not in CASES]
    if unknown:
        parser.error(f"unknown case {', '.join(unknown)}")

    for name in args.cases:
        scr, source, scale, ticks, bound, prepare = CASES[name]
        started = time.time()
        grid = Grid(scr=scr, dc_stiff=True)
        z_g = rule_calc.z_g_words(scr, scale)
        bank = replace(reset_bank(), r_g=z_g.real, x_g=z_g.imag)
        check_plant(grid, bank)
        plant, links, reference, lead = prepare(bank, grid, ticks)

        # target of the test: fixed point of the rule and the plant at the link of the hold
        case = rule_calc.Case(name, scr, source, links[-1], reference, scale, args.damping)
        i_grid, turn, cut, _, _ = case.fixed_point()
        target = i_grid / turn
        print(f"{name}: Z_g {z_g.real:.6f} {z_g.imag:+.6f}j pu, damping share {args.damping:g} pu, "
              f"fixed point of the rule {target.real:.4f} {target.imag:+.4f}j pu (cut {cut}), "
              f"searching {len(links)} ticks of converter voltage within VLIM", flush=True)

        def largest(first):
            reach = Reach(plant, links, target, bound, bank, lead + first)
            misses, excess = reach.search(converter_voltage(plant, grid), args.iterations)
            print(f"{name}: largest distance from the rule from hold tick {first} is "
                  f"{misses[lead + first:].max():.3f} pu (bound {bound}), voltage at most {excess:+.4f} pu "
                  f"beyond VLIM", flush=True)
            return misses[lead + first:].max()

        # bisect on the hold tick, since a later start can only keep the bound more easily
        if largest(args.first) > bound:
            print(f"{name}: the search finds no voltages that keep the current within {bound} pu of the rule "
                  f"from hold tick {args.first}", flush=True)
        elif args.earliest:
            low, high = -1, args.first
            while high - low > 1:
                middle = (low + high) // 2
                if largest(middle) <= bound:
                    high = middle
                else:
                    low = middle
            print(f"{name}: the plant can be within {bound} pu of the rule from hold tick {high}", flush=True)
        print(f"{name}: done in {time.time() - started:.0f} s", flush=True)


if __name__ == "__main__":
    main()
