Tuning
======

Default current-loop gains
--------------------------

The reset values of the imb_cc bank give a grid-current step at SCR 6 an
overshoot of 2.9 %, against the 5 % that the specification allows. They were
found with the floating-point loop model in ``dv/model/imb_model/loop.py`` and
the search in ``dv/model/imb_model/tuning.py``. You can repeat the search and
print every figure below with::

   cd dv/model
   python3 -m imb_model.tuning --search

.. list-table::
   :header-rows: 1

   * - Bank word
     - Value (per unit)
     - Word
   * - ``kp``
     - 1.0
     - 0x04000
   * - ``ki_ts``
     - 0.000977 (2^-10)
     - 0x00100
   * - ``k_d``
     - 2.0
     - 0x08000
   * - ``k_ff``
     - 0.5
     - 0x02000
   * - ``x_dec``
     - 0.14 (L1 + L2, unchanged)
     - 0x008F6

The words are in the formats of doc/regs_cc.rst, which is Q0.18 for
``ki_ts`` and Q3.14 for the others.

``kp`` and ``k_d`` are in units of the base impedance (0.4763 ohm), and
``ki_ts`` is the integral gain times the 62.5 us tick.

Plant and loop model
~~~~~~~~~~~~~~~~~~~~

The plant is the LCL filter on a Thevenin grid, in per unit of 1 MVA, 690 V
and 50 Hz:

.. list-table::
   :header-rows: 1

   * - Element
     - Value
   * - Converter-side inductor L1
     - 0.10 pu
   * - Filter capacitor Cf
     - 0.05 pu
   * - Grid-side inductor L2
     - 0.04 pu
   * - Grid impedance
     - 1/SCR pu at X/R 10
   * - LCL resonance
     - 1.32 kHz on a stiff grid, 0.86 kHz at SCR 6

The model steps the plant exactly with a rotating grid source. Each tick it
samples the grid current, the converter current and the voltage at the point
of connection at the apex. The duty computed from sample k is held for the
whole of tick k+1, so the effective delay is 1.5 Ts (94 us), and the
modulation angle is advanced by 1.5 omega Ts to match. The controller is the
one in doc/cc.rst reduced to the positive sequence: a dq PI on the error,
omega L decoupling with ``x_dec``, feedforward of the grid voltage through a
DSOGI positive-sequence filter (gain sqrt 2, as the imb_sync default) scaled
by ``k_ff``, and ``k_d`` times the capacitor current subtracted in the
stationary frame. The PLL is taken as ideal, and PWM ripple and the
fixed-point rounding are left out.

Method
~~~~~~

Each candidate is scored by a 0.5 pu step of the d-axis grid current
reference, started from the exact steady state of the loop. Overshoot is the
peak of the continuous d-axis grid current, taken eight times per tick, above
the reference, as a fraction of the step. The stability of the resonance is
the largest pole radius of the closed-loop tick map among its oscillating
modes.

The search covers ``kp`` of 1.0, 1.25 and 1.5, ``k_d`` of 1.2, 1.6 and 2.0,
``ki_ts`` of 0.0005 to 0.004 and ``k_ff`` of 0.5, 0.75 and 1.0. It keeps the
candidates whose resonant poles stay within a radius of 0.97 at every SCR
from 2 to a stiff grid and whose overshoot stays within 3 % at SCR 3, 6 and
20 and on a stiff grid, which leaves 2 points of margin to the 5 % limit.
Among those it takes the strongest integrator and then the least overshoot.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Overshoot
   * - SCR 6, default gains
     - 2.85 %
   * - SCR 3, 10, 20 and stiff grid
     - 2.16 %, 2.96 %, 2.65 %, 2.06 %
   * - SCR 6, ``kp`` times 0.8 or 1.2
     - 3.34 %, 2.89 %
   * - SCR 6, ``ki_ts`` times 0.8 or 1.2
     - 2.54 %, 3.15 %
   * - SCR 6, ``k_d`` times 0.8 or 1.2
     - 2.28 %, 3.55 %
   * - SCR 6, ``k_ff`` times 0.8 or 1.2
     - 2.11 %, 3.61 %
   * - SCR 6, DSOGI gain 1 or 2
     - 2.40 %, 3.30 %

At SCR 6 the 0.5 pu step rises to 90 % in 1.7 ms and settles within 2 % in
9.8 ms, and the q-axis current moves by at most 16 % of the step. The
resonant poles stay within a radius of 0.73 at SCR 6 and 0.86 on a stiff
grid. A balanced sag to 0.5 pu at SCR 6 from 0.5 pu of active current moves
the current by at most 0.45 pu.

The feedforward gain is the main trade. With ``k_ff`` at 1.0 the filtered
grid voltage that the loop feeds forward contains the drop that its own
current makes on the grid impedance, and on a weak grid this slow positive
feedback adds a hump to the step. No gains with full feedforward kept the
overshoot within 3 % over the SCR range, and the best stayed near 4 % at
SCR 6 with about 25 % on a stiff grid. Halving the feedforward costs little in
a sag, because the DSOGI delays the feedforward by several milliseconds and
the first part of the current error is carried by ``kp`` either way. The
remaining error after a sag is cleared by the integrator in tens of
milliseconds.

Check with the integer model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test ``model_loop`` closes the same plant around the bit-exact model of
imb_sync, imb_cc and imb_mod (doc/model.rst) with the reset banks, so the
PLL, the DSOGI of imb_sync, the rounding and the modulator are all in the
loop. The compare set of each tick is turned back into the phase voltages
that it applies for the next tick. The loop first settles for 3,000 ticks,
the first 2,000 of them with ``ki_ts`` raised 16 times to clear the start-up
transient, and then the d-axis reference steps by 0.2 pu with half-links of
1.2 pu. Overshoot is the peak of id+ as imb_cc computes it (r17) above the
reference.

.. list-table::
   :header-rows: 1

   * - Grid
     - Overshoot
     - 90 % of the step after
   * - SCR 3
     - 7.98 %
     - 46 ticks
   * - SCR 6
     - 3.02 %
     - 27 ticks (1.7 ms)
   * - SCR 20
     - 2.65 %
     - 15 ticks
   * - Stiff grid
     - 2.06 %
     - 9 ticks

At SCR 6 and above this agrees with the loop model within 0.6 points. At
SCR 3 the PLL follows the voltage that the current itself moves, which the
loop model leaves out, and the overshoot exceeds 5 %. The specification sets
the limit at SCR 6 only, and ``make test-model_loop`` checks that case.

Note that the step must stay inside the linear range of imb_mod. With
``kp`` at 1.0 the d voltage jumps by the size of the step in the first tick,
and the vector limit is about 0.577 (Vp + Vn). At 1.0 pu grid voltage a step
above about 0.15 pu with half-links of 1.0 pu, or above about 0.38 pu with
half-links of 1.2 pu, reaches the limit, and the response then shows the
limit and the anti-windup rather than the tuning. The loop also has a slow
tail (the integrator time constant is about 64 ms), so a step test must start
from a settled loop or measure against the reference.

The top-level overshoot test measures the step on the whole chip with these
reset values. The model figures above are a design aid and not the
measurement that signs off the requirement.
