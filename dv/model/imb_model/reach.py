"""Reach of the plant in the link-step cases"""
import argparse
import math
import os
import time
from dataclasses import replace

# Keep BLAS to one thread. The matrices are small, and on a loaded machine
# a thread pool makes each product about a hundred times slower.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402
from scipy.optimize import minimize  # noqa: E402

from .loop import OMEGA_BASE, TS
from . import ride_cases as rc
from .ride import V_BASE, Grid, reset_bank


def rule_of(vc, links, reference, bank, imax=1.0):
    """Current of the rule with Z_g 0 for each magnitude of the filter voltage and its link,
    and its derivative by that magnitude (the current limit is taken as not acting)."""
    allowed = np.maximum(0.0, bank.k_lim * links / V_BASE - bank.v_margin)
    impedance = bank.z_filter
    v_star = vc + impedance * reference
    size = np.abs(v_star)
    cut = size > allowed
    scale = np.where(cut, allowed / size, 1.0)
    current = (scale * v_star - vc) / impedance
    slope = np.where(cut, (-allowed * v_star.real / size**3 * v_star + scale - 1.0) / impedance, 0.0)
    return current * np.minimum(1.0, imax / np.maximum(np.abs(current), 1e-12)), slope


class Reach:
    """Best converter voltage of each tick for the rule, from a saved plant state.

    The plant is linear in the converter voltage, so the states of every tick
    are a fixed free response plus one matrix times the voltages. Each voltage
    is given in the frame of the filter voltage at the start, turning at the
    grid frequency. A voltage outside VLIM of its tick is penalised, and the
    distance from the rule is raised to the eighth power so that the search
    works on the largest distances.
    """

    POWER = 8
    PENALTY = 1.0e7

    def __init__(self, plant, links, reference, bank, first):
        self.links = np.asarray(links, dtype=float)
        self.reference = reference
        self.bank = bank
        self.first = first
        ticks = len(links)
        start = math.atan2(plant.x[1].imag, plant.x[1].real) - OMEGA_BASE * plant.t
        turn = np.exp(1j * (start + OMEGA_BASE * (plant.t + (np.arange(ticks) + 0.5) * TS)))

        # free response and the response of each tick's state to each voltage
        free = np.zeros((ticks, 3), dtype=complex)
        x = plant.x.copy()
        for k in range(ticks):
            source = plant.psi[1] * plant.e_pos * np.exp(1j * OMEGA_BASE * (plant.t + k * TS))
            x = plant.phi @ x + source
            free[k] = x
        gain = np.zeros((ticks, 3), dtype=complex)
        x = plant.gamma.astype(complex)
        for k in range(ticks):
            gain[k] = x
            x = plant.phi @ x
        self.free = free
        self.response = {}
        for state in (1, 2):
            matrix = np.zeros((ticks, ticks), dtype=complex)
            for k in range(ticks):
                matrix[k, :k + 1] = gain[k::-1, state] * turn[:k + 1]
            self.response[state] = matrix
        self.vlim = bank.k_lim * self.links / V_BASE
        self.weight = (np.arange(ticks) >= first).astype(float)

    def evaluate(self, values):
        """Distances from the rule, the cost and its gradient by the real and imaginary parts."""
        ticks = len(self.links)
        v = values[:ticks] + 1j * values[ticks:]
        vc = self.free[:, 1] + self.response[1] @ v
        ic = self.free[:, 2] + self.response[2] @ v
        magnitude = np.abs(vc)
        frame = np.conj(vc) / magnitude
        current = ic * frame
        rule, slope = rule_of(magnitude, self.links, self.reference, self.bank)
        error = current - rule
        distance = np.maximum(np.abs(error), 1e-12)
        scaled = distance / rc.TRACK_PU
        cost = float(np.sum(self.weight * scaled**self.POWER))

        # chain rule through the current in the frame of vc and the rule of |vc|
        factor = self.weight * self.POWER * scaled**(self.POWER - 1) / rc.TRACK_PU / distance
        g = factor * np.conj(error)
        on_current = g * frame
        on_voltage = ((-1j * g * current).real / magnitude**2 * (-1j) * np.conj(vc)
                      - (g * slope).real / magnitude * np.conj(vc))
        beta = on_current @ self.response[2] + on_voltage @ self.response[1]
        gradient = np.concatenate([beta.real, -beta.imag])

        # keep every voltage within VLIM of its tick
        size = np.maximum(np.abs(v), 1e-12)
        over = np.maximum(size - self.vlim, 0.0)
        cost += float(self.PENALTY * np.sum(over**2))
        push = 2.0 * self.PENALTY * over / size
        gradient += np.concatenate([push * v.real, push * v.imag])
        return distance, cost, gradient

    def objective(self, values):
        """Root of the cost of the order of the power, so that the search sees its scale."""
        _, cost, gradient = self.evaluate(values)
        root = max(cost, 1e-300) ** (1.0 / self.POWER)
        return root, gradient * root / (self.POWER * max(cost, 1e-300))

    def search(self, start, iterations):
        ticks = len(self.links)
        first = start * np.minimum(1.0, 0.99 * self.vlim / abs(start))
        values = np.concatenate([first.real, first.imag])
        result = minimize(self.objective, values, jac=True, method="L-BFGS-B",
                          options={"maxiter": iterations})
        v = result.x[:ticks] + 1j * result.x[ticks:]
        return self.evaluate(result.x)[0], float(np.max(np.abs(v) - self.vlim))


def converter_voltage(plant, grid):
    """Converter voltage of the steady state, in the frame of the filter voltage."""
    vc = plant.x[1]
    return (vc + complex(grid.r1, grid.l1) * plant.x[0]) * np.conj(vc) / abs(vc)


def hold_case(bank):
    grid = Grid(scr=6.0, dc_stiff=True)
    stage = rc.bring_up(bank, grid, vdc=rc.STEP_HOLD_FROM, settle=400, host_refs=(0.0, 0.0, 0.0, 0.0))
    rc.ramp_host(stage, bank, rc.STEP_HOLD_REF)
    links = [rc.STEP_HOLD_TO] * rc.STEP_HOLD_TICKS
    return stage.plant, grid, links, rc.STEP_HOLD_REF, rc.STEP_HOLD_FIRST


def highgrid_case(bank):
    grid = Grid(scr=6.0, dc_stiff=True)
    stage = rc.bring_up(bank, grid, vdc=rc.STEP_HIGH_FROM, settle=400, host_refs=(0.0, 0.0, 0.0, 0.0))
    stage.plant.set_source((1.1, 1.1, 1.1))
    stage.run(800)
    rc.ramp_host(stage, bank, 1.0 + 0j)
    low = rc.STEP_HIGH_VLIM * V_BASE / bank.k_lim
    steps = int((rc.STEP_HIGH_FROM - low) / 2) + 1
    links = [rc.STEP_HIGH_FROM - (rc.STEP_HIGH_FROM - low) * min(k + 1, steps) / steps
             for k in range(steps + rc.STEP_HOLD_TICKS)]
    return stage.plant, grid, links, 1.0 + 0j, steps + rc.STEP_HOLD_FIRST


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--iterations", type=int, default=2000)
    args = parser.parse_args()
    bank = replace(reset_bank(), r_g=0.0, x_g=0.0)
    for name, case in (("cut_hold_top", hold_case), ("cut_highgrid_top", highgrid_case)):
        started = time.time()
        plant, grid, links, reference, first = case(bank)
        print(f"{name}: searching {len(links)} ticks of converter voltage within VLIM", flush=True)
        reach = Reach(plant, links, reference, bank, first)
        misses, excess = reach.search(converter_voltage(plant, grid), args.iterations)
        within = next((k for k in range(len(misses)) if misses[k:].max() <= rc.TRACK_PU), None)
        print(f"{name}: largest distance from the rule from tick {first} is {misses[first:].max():.3f} pu, "
              f"within {rc.TRACK_PU} pu from tick {within}, voltage at most {excess:+.4f} pu beyond VLIM "
              f"({time.time() - started:.0f} s)", flush=True)


if __name__ == "__main__":
    main()
