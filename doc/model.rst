Reference model
===============

The reference model is the Python package ``imb_model`` in ``dv/model``. Its
integer model computes one control tick of imb_ctrl bit for bit: the engines
of imb_sync, imb_cc, imb_mod and imb_outer, their side logic, the shared
CORDIC and the helper of imb_outer. Beside it sit five floating-point
models: an exact twin of the integer model that bounds its rounding error,
real-number models of imb_cc and imb_outer written from their equations
rather than their schedules, a loop model of the current controller and
the LCL plant that is used for gain tuning, and a model of the whole control
law closed around the plant of the testbench, on which the reset values and
the feasible references are chosen (doc/tuning.rst). The package is
written from the unit specifications and the shared packages only, never
from the RTL.

The package needs Python 3.11 with NumPy and SciPy.

Integer model
-------------

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``engine.py``
     - Engine arithmetic (``mac``, ``clamp``, ``b_reg``), the table hazard
       check and the ``Engine`` class, which runs a schedule step by step or
       clock by clock over its register file, accumulator and flags
   * - ``cordic.py``
     - The CORDIC iterations, pre- and post-scaling of doc/cordic.rst
   * - ``cordic_port.py``
     - Slot check and result timing of the shared CORDIC
   * - ``tables.py``
     - Reads the schedule tables out of doc/sync.rst, doc/cc.rst,
       doc/mod.rst and doc/outer.rst, and the clocks of the supervisor and
       the helper out of doc/outer.rst
   * - ``pkg.py``
     - Reads ``CORDIC_SLOTS``, ``CORDIC_LAT`` and the register file sizes
       (``SYNC_N_REGS``, ``CC_N_REGS``, ``MOD_N_REGS``, ``OUTER_N_REGS``)
       from imb_sched_pkg
   * - ``ctrl.py``
     - One class per unit with its engine inputs, conditions, limit pairs,
       CORDIC requests and exports, the supervisor and helper of imb_outer,
       and ``CtrlModel``, which runs them together
   * - ``ticklog.py``, ``compare.py``
     - Tick log reader and writer, and the comparison against a logged run
   * - ``current.py``, ``outer.py``
     - imb_cc and imb_outer in real numbers, and the checks that replay the
       integer model through them
   * - ``loop.py``, ``tuning.py``
     - Floating-point current loop with the LCL plant, and the gain search
   * - ``ride.py``, ``ride_cases.py``
     - The whole control law in real numbers with the plant of the
       testbench, and the ride-through, limit, start-up and
       feasible-reference cases run on it
   * - ``reach.py``
     - Search of the best converter voltage of every tick of the two
       link-step cases of the feasible references, for the reach of the plant

The schedules are taken from the tables in the unit specifications each time
the model is built, so a change to a table reaches the model without an edit.
A table that does not parse, that reads a register less than three steps
after writing it, or that uses a register beyond the size in imb_sched_pkg
stops the model with an error.

Tick execution
~~~~~~~~~~~~~~

``CtrlModel.run_tick`` takes the inputs of one tick: the twelve raw words and
the normalisation word of the frame, ``run``, ``tripped``, the outer phase,
T_HALF, the four active banks and the outer configuration words. At F every
unit latches them, and the tick-crossing results move from their next to
their current copy. imb_outer runs only in a tick whose outer phase is 1.
The model then steps the engines together, one clock at a time from F, until
the last step of imb_mod at F+404, after the last CORDIC result of the tick. In
every clock it evaluates, against the state at the start of the clock:

#. the CORDIC result and the helper result that become valid in that clock,
#. the operand read of step c-1 and the write-back of step c-3 of each
   engine, with the conditions and limit pairs of the write-back clock,
#. the side logic of each unit (CORDIC requests, supervisor evaluation,
   helper starts, shadow request, exports).

Only then do the writes of the clock land. A value written in clock c is
therefore seen from clock c+1 on, in this unit and in the others, as the
engine specification requires. A clock in which no engine reads or writes
back and no side logic acts changes nothing, so the model skips it
(Top-level testbench, Model replay). The register file and flags of a unit are
taken in the clock of its ``o_done``, and the shadow set in the clock of the
shadow request. The tick ends with the apex that follows it, at which a
complete next copy of the outer references becomes the current copy.

The output of a tick is every engine register file and its flags, the sync
flags, the shadow set and ``cmp_sat``, the outer references that imb_cc read
in the tick, and the supervisor state, its tick count and its two events.
The model starts from the reset values of the specifications, so a
comparison must start at the first tick after reset.

What the model covers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Covered
     - Not covered
   * - imb_sync, imb_cc, imb_mod, imb_outer
     - Every engine step, condition, limit pair, flag and external operand,
       the host or outer reference select of imb_cc, the square roots,
       the applied limit and the flags of imb_mod, the supervisor, envelope counters, helper
       and reference copies of imb_outer
     - Valid bits of the exports, ``o_norm``, ``o_obs`` and the assertions,
       which the RTL checks itself
   * - CORDIC
     - Results and their clocks for every slot
     - Requests outside a slot, which stop the model with an error
   * - Inputs
     - Values at F (``run``, ``tripped``, banks, T_HALF, configuration)
     - Changes of ``tripped`` and of the configuration inside a tick, which
       imb_outer latches at F, so they take effect in the next tick
   * - Timing
     - Clocks from F
     - The apex position, which the model takes as after the last outer
       write-back and before the next F
   * - Other units
     - None
     - imb_sdm, imb_prot, imb_pwm, imb_seq, imb_regs and the recorder. Their
       results enter as logged inputs, and the latency comes from the log
   * - Reset
     - The reset state at the first logged tick
     - A reset inside a tick. The logger starts a new file after a reset

Comparison
----------

You replay a tick log with::

   cd dv/model
   python3 -m imb_model.compare --bound PATH/tick.log

The reader accepts the records of doc/testbench.rst (``T``, ``F``, ``P``,
``B``, ``C``, ``A``, ``X``, ``K``, ``R``, ``S``, ``L``, ``Y``, ``E``). Any other
line, a repeated record in one tick, or a record before the first ``T`` is
an error. imb_cc takes its reference source for the tick from ``A``, the
``OUTER_MODE`` of the apex, and from ``C`` only in a log without ``A``.
The comparison fails on:

* a tick without an ``R`` record for every unit that ran, an ``S`` record,
  a bank or the configuration,
* an ``R`` record of imb_outer in a tick that is not an outer tick, or an
  ``R`` record whose length differs from the register file size,
* any bit of difference in a register file, the flags, the shadow set,
  ``cmp_sat``, the sync flags, the outer references or the supervisor
  record,
* a tick other than the last without an ``L`` or ``E`` record, or a latency
  above 480 clocks.

The last tick of a file may lack its imb_outer record and its ``E`` record,
because a reset or the end of the run can cut it after the other units. The
comparison stops at the first tick that differs and prints the tick number,
the log line, and every differing register with its name and both values.

Error bounds
------------

The exact twin of the integer model runs the same schedules with real
numbers. Its engine skips every rounding and saturation, ``B_REG`` and the
rounding of sin, cos, omega and the ``q15`` operands of imb_outer to 18 bits
become plain divisions, the CORDIC returns exact cosines, sines, magnitudes,
angles and quotients, and the helper of imb_outer divides and takes roots
exactly. For every tick
the twin is loaded with the state of the integer model at F and runs the
tick. The difference between the two, taken on every register that a table
writes, is the fixed-point error of one tick. It is reported and not
checked.

A tick is left out of the bound when one of its raw words, or one in the
300 ticks before it, lies outside the modulator range, when the twin takes
another branch (a flag, the angle wrap or the voltage condition of
imb_sync), or when an exact value leaves the 32-bit range. Those differences
are behaviour, not rounding. The DDSRF filters and the DSOGI carry a frame
outside the range for about 300 ticks and drive the registers to hundreds of
per unit meanwhile. Errors are in LSBs of each register's own format.

.. list-table:: Largest one-tick error over the three runs of ``make test-ctrl_random`` (1,510 of 4,500 ticks used)
   :header-rows: 1

   * - Registers
     - Format
     - Largest error
   * - Normalised raw words (all units)
     - Q12.20
     - 0.5 LSB
   * - imb_sync DSOGI states, sequences, v+dq and v-dq, magnitudes
     - Q12.20
     - 2.7 LSB
   * - imb_sync omega, integrator, angles
     - Q12.20, Q4.28
     - 8.2 LSB
   * - imb_sync sin and cos for the next tick
     - Q2.16
     - 0.9 LSB
   * - imb_cc calibrated currents, Clarke, damping term
     - Q12.20
     - 9.1 LSB
   * - imb_cc integrators of both sequences
     - Q12.20
     - 1.7 LSB
   * - imb_cc DDSRF filter states, filtered ``|v-dq|``
     - Q12.20
     - 1.0 LSB
   * - imb_cc omega times current or voltage
     - Q12.20
     - 32 LSB
   * - imb_cc decoupled dq currents and errors
     - Q12.20
     - 186 LSB
   * - imb_cc cut and reference in use
     - Q12.20
     - 185 LSB
   * - imb_cc voltage references
     - Q12.20
     - 185 LSB
   * - imb_mod reciprocals of Vp and Vn
     - Q3.28
     - 3,197 LSB (1.2e-5)
   * - imb_mod vectors, phases, zero sequence and duties
     - Q12.20
     - 11,863 LSB (0.011)
   * - imb_mod compare values
     - clocks
     - 41.6
   * - imb_outer link error, iq+ and negative-sequence references
     - Q12.20
     - 24 LSB
   * - imb_outer factors and radicands of the active remainder
     - Q12.20
     - 164 LSB
   * - imb_outer integrator, id+ reference
     - Q12.20
     - 320 LSB

The figures come from one run of ``make test-ctrl_random`` on this tree,
which prints one line per register. The largest error of imb_cc, 186 LSBs,
is 1.8e-4 pu, in the q-axis error and the reference in use that the cut
sets. The errors of imb_mod are far larger than those of the other units
(up to 0.011 pu in a duty and 42 clocks in a compare value) and have not
been explained. The id+ reference and the integrator of imb_outer are
clamped to ``id_max``, the root of the radicand, and where the radicand is
close to zero the root turns its error of a few LSBs into a larger step.

Current controller in real numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``current.py`` holds ``CcFloat``, one tick of imb_cc written from the
Controller section of doc/cc.rst: calibration, Clarke, Park of both frames,
DDSRF decoupling, errors, tracking differences, integrators, both outputs
and the filters, with no rounding and without the schedule. ``CcCheck``
replays every tick of a comparison through it. The float starts from the
register words that the integer model left in the previous tick and reads
the same inputs, and it takes the integrator conditions from the engine
flags of the integer model, so a tie on a sign does not count as an error.
Differences are taken relative to the value where it exceeds 1 pu, and the
ticks after a raw word outside the modulator range are left out.
ctrl_random fails when a difference exceeds 2e-4 (pu, or relative above
1 pu) in the damping term, the decoupled currents, the integrators, the
voltage references or the filters.

Outer loop in real numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~

``outer.py`` holds ``OuterFloat``, the controller and supervisor of
doc/outer.rst written from the equations of its Controller and Supervisor
sections with no rounding and without the schedule. ``OuterCheck`` replays
every outer tick of a comparison through it. The float starts each outer
tick from the integer state of the previous one and reads the same inputs,
so the differences are the error of one tick. The scale k has 16 fractional
bits, so the reference errors are taken relative to the sum
s = ``|iq_t| + in_mag`` wherever s exceeds 1 pu, and id+ is compared as its
square.

``OuterFloat`` also holds the rules that answer the cut of imb_cc. Its
inputs carry the cut of the tick per axis (``cut_d``, ``cut_q``) and the
import floor ``i_floor``, all zero by default, which gives the outer loop
without the feasible references. A DC-link integrator step whose sign
opposes ``cut_d`` is not taken, the recovery ramp holds while it would move
iq+ against ``cut_q``, the reactive share is scaled into ``IMAX -
i_floor``, and the active remainder is taken from iq+ plus ``cut_q`` and
never falls below the floor.

``model_outer`` runs the integer model on 2,400 synthetic ticks with a new
outer bank, configuration and grid every 48 ticks (``IMAX`` over its whole
range, large DC-link errors so that id+ meets its clamp) and applies the
checks below. ctrl_random prints the same figures for its own runs.

.. list-table:: Checks of ``OuterCheck``
   :header-rows: 1

   * - Check
     - Bound
   * - Supervisor state and tick count
     - Equal on every outer tick
   * - Square of id+
     - 5e-4 pu^2
   * - iq+, id- and iq-
     - 2e-4 pu
   * - Peak current ``hypot(id+, iq+) + hypot(id-, iq-)`` above ``IMAX``,
       wherever d = ``IMAX - |I-|`` is at least 0.1 pu
     - 1e-4 pu, the figure that doc/outer.rst gives

Loop model
~~~~~~~~~~

``loop.py`` closes the positive-sequence current controller around the LCL
plant and a Thevenin grid in alpha-beta, with the transport delay of the
design, and ``tuning.py`` searches the gains. The controller follows the
positive frame of doc/cc.rst, including the vector limit of imb_mod, and
the back-calculation of the
integrators against the scale of the previous tick with ``k_track``. It has
no negative-sequence controller, no DDSRF decoupling and no outer loop, so
its figures hold for a balanced grid. Its vector limit scales the whole
vector and keeps its angle, which is simpler than the limit of imb_mod towards
the anchor of imb_cc.

``python3 -m imb_model.tuning`` also holds an iq reference of -0.8 pu at a
vector limit of 1.05 pu for 100 ticks at SCR 6 and then removes the limit.

.. list-table:: Recovery from the limit in the loop model, reset gains
   :header-rows: 1

   * - ``k_track``
     - Ticks limited
     - iq at the release
     - Overshoot after the release
     - Error within 20 % of the step
   * - 0 (integrators free)
     - 100
     - -0.525 pu
     - 28.2 %
     - after 81 ticks
   * - 0.5 (reset value)
     - 88
     - -0.561 pu
     - 0 %
     - not within 300 ticks

With the reset value the tracking term pulls the q integrator to about
+0.24 pu while the limit acts, against the sign of the error. After the
release the proportional term takes the current to about -0.56 pu, and the
integrator, with ``ki_ts`` at 2^-10, needs about a thousand ticks to remove
the rest. The limit model is simpler than imb_mod (no zero sequence, a
fixed limit), so the figures are a guide for the top-level windup test and
are not checked.

Control law in real numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ride.py`` closes imb_sync, imb_cc, imb_mod and imb_outer in real numbers
around the LCL filter, the Thevenin grid and the DC link of the testbench,
once per tick with the delay of the design. ``reset_bank`` reads the reset
values from the register package, the words of the feasible references by
their field names, and keeps the values of doc/tuning.rst for a word that
the package does not hold under that name (``test-model_ride`` prints the
source of each). ``Limit`` forms VLIM' from the link hold, the filtered
``|v-dq|`` and the filtered damping share of the previous tick, ``feasible_reference`` is the cut of one tick and returns
the reference in use, the cut per axis, the flags and the anchor, and
``limit_anchor`` is the vector limit of imb_mod on the positive vector.

``ride_cases.py`` holds every case of ``make test-model_ride``. A case whose
reference is infeasible is judged against ``rule_current``, the fixed point
of the rule for the filter voltage that the plant's values give for a
current. It reads only the grid source, the grid impedance, L1, L2 and the
resistances of the filter, the link voltage and the programmed words
(``Z_g``, ``v_margin``, ``k_lim``), never the state of the model.
``cut_hold_top`` and ``cut_highgrid_top`` judge every tick as their
top-level tests do instead, against the rule applied to the filter voltage,
the grid current and the link of that tick.

``loop.py`` also holds ``CutLoop``, the current loop of the previous section
with the rule and its lag in front of it, and ``cut_response``, which
linearises it around the fixed point of the rule. doc/tuning.rst (Lag of the
cut) gives its figures.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``model_engine``
     - ``mac``, ``clamp`` and ``b_reg`` against an exact rational reference
       over 20,000 random operands, the step interpreter and the hazard check
   * - ``model_cordic``
     - CORDIC results against the accuracy table of doc/cordic.rst and the
       special cases of linear vectoring
   * - ``model_compare``
     - A 60-tick log written by the model passes, and eighteen copies with
       one fault each fail with the expected message: a flipped register,
       flag, compare value, sync flag, outer register, outer reference or
       supervisor field, a missing or stray record, a late tick, an unknown
       or short line, an empty file. A log in which the supervisor trips
       and the trip falls inside a tick passes, and fails without its ``K``
       record
   * - ``model_tuning``
     - The default gains against the 5 % overshoot limit at SCR 6, the
       resonant poles from SCR 2 to a stiff grid, the bank reset values, and
       the convergence of the rule of the cut with the reset lag at SCR 3
       and SCR 2 with ``Z_g`` 0
   * - ``model_loop``
     - A 0.2 pu current step at SCR 6 with the integer model closing the loop
       around the plant of doc/tuning.rst, against the 5 % overshoot limit
       on the grid current
   * - ``model_outer``
     - The outer loop of the integer model against ``OuterFloat`` on random
       banks, configurations and grids (above)
   * - ``ctrl_random``
     - Three runs of 1,500 random ticks of the control datapath replayed
       through the integer model, ``CcCheck`` and ``OuterCheck``
       (doc/testbench.rst)
   * - ``model_ride``
     - Every ride-through, limit, start-up and feasible-reference case of
       doc/tuning.rst on the model of the whole control law with the reset
       values

``model_loop`` measures the grid current of the plant in the dq frame at
each sample. The decoupled id+ of imb_cc is printed beside it. In a step it
runs ahead of the grid current for a few dozen ticks, because the DDSRF
cross terms use filtered currents of the other sequence, so it is not the
figure that the requirement bounds.

.. list-table:: Results of the model tests (``make test-<test>``)
   :header-rows: 1

   * - Test
     - Result
   * - ``model_engine``, ``model_cordic``, ``model_compare``
     - Pass
   * - ``model_tuning``
     - Pass, 2.85 % overshoot at SCR 6
   * - ``model_loop``
     - Fails (known issue). The step reaches the vector limit in 2 ticks,
       because the limit takes the damping bound from VLIM first, so the
       linear loop is not measured: -1.10 % overshoot of the grid current,
       and the decoupled id+ of imb_cc peaks at 8.81 % above the reference.
       The limit towards the anchor changes where the vector goes once the
       limit acts, not whether it acts, so it does not change this result
   * - ``model_ride``
     - Fails (known issue), 26 of 36 required cases pass (Tuning, Results)
   * - ``model_outer``
     - Pass over 600 outer ticks: id+ squared within 2.5e-5, iq+ within
       1.5e-5, id- and iq- within 4.6e-6, peak current at most 8.6e-6 pu
       above ``IMAX``
