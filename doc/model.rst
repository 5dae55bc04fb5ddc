Reference model
===============

The reference model is the Python package ``imb_model`` in ``dv/model``. It
has two parts. The integer model computes one control tick of imb_ctrl bit
for bit: the engines of imb_sync, imb_cc and imb_mod, their side logic and
the shared CORDIC. The floating-point model covers the current loop and the
LCL plant and is used for gain tuning (doc/tuning.rst). The model is written
from the unit specifications and the shared packages only, never from the
RTL.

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
     - Reads the schedule tables out of doc/cc.rst, doc/mod.rst and
       doc/sync.rst
   * - ``pkg.py``
     - Reads ``CORDIC_SLOTS`` and ``CORDIC_LAT`` from imb_sched_pkg
   * - ``ctrl.py``
     - One class per unit with its engine inputs, conditions, limit pairs,
       CORDIC requests and exports, and ``CtrlModel``, which runs them
       together
   * - ``ticklog.py``, ``compare.py``
     - Tick log reader and writer, and the comparison against a logged run

The schedules are taken from the tables in the unit specifications each time
the model is built, so a change to a table reaches the model without an edit.
A table that does not parse, or that reads a register less than three steps
after writing it, stops the model with an error.

Tick execution
~~~~~~~~~~~~~~

``CtrlModel.run_tick`` takes the inputs of one tick: the twelve raw words and
the normalisation word of the frame, ``run``, the outer phase, T_HALF and the
three active banks. At F every unit latches them, and the tick-crossing
results move from their next to their current copy. The model then steps all
three engines together, one clock at a time from F. In every clock it
evaluates, against the state at the start of the clock:

#. the CORDIC result that becomes valid in that clock,
#. the operand read of step c-1 and the write-back of step c-3 of each
   engine, with the conditions and limit pairs of the write-back clock,
#. the side logic of each unit (CORDIC requests, shadow request, exports).

Only then do the writes of the clock land. A value written in clock c is
therefore seen from clock c+1 on, in this unit and in the others, as the
engine specification requires. The register file and flags of a unit are
taken in the clock of its ``o_done``, and the shadow set in the clock of the
shadow request.

The output of a tick is every engine register file and its flags, the sync
flags, the shadow set and ``cmp_sat``. The model starts from the reset
values of the specifications, so a comparison must start at the first tick
after reset.

Adding a unit
~~~~~~~~~~~~~

A unit is a subclass of ``Unit`` in ``ctrl.py`` that returns its table and
register reset values and answers ``a_ext``, ``b_ext``, ``cond`` and
``limit`` for its own engine. ``side`` runs once per clock for requests and
exports. The negative-sequence controller of imb_cc fills reserved steps of
the imb_cc table, so it needs only new engine inputs in ``CcUnit``. imb_outer
joins as a fourth unit in ``CtrlModel.unit_list`` with its own log records.

Comparison
----------

You replay a tick log with::

   cd dv/model
   python3 -m imb_model.compare --bound PATH/tick.log

The reader accepts the records of doc/interface.rst (``T``, ``F``, ``P``,
``B``, ``R``, ``S``, ``L``) and one more, ``Y <sync flags>``, that the
control datapath harness writes in the clock of the imb_sync ``o_done``. Any
other line, a repeated record in one tick, or a record before the first
``T`` is an error. The comparison fails on:

* a tick without an ``R`` record for a unit, an ``S`` record, or a bank,
* any bit of difference in a register file, the flags, the shadow set,
  ``cmp_sat`` or, where logged, the sync flags,
* a tick other than the last without an ``L`` record, or a latency above 480
  clocks.

It stops at the first tick that differs and prints the tick number, the log
line, and every differing register with its name and both values.

Error bounds
------------

The exact twin of the integer model runs the same schedules with real
numbers. Its engine skips every rounding and saturation, ``B_REG`` and the
rounding of sin, cos and omega to 18 bits become plain divisions, and the
CORDIC returns exact cosines, sines, magnitudes, angles and quotients. For
every tick the twin is loaded with the state of the integer model at F and
runs the tick. The difference between the two, taken on every register that
a table writes, is the fixed-point error of one tick. It is reported and not
checked.

A tick is left out of the bound when one of its raw words lies outside the
modulator range, when the twin takes another branch (a flag, the angle wrap
or the voltage condition of imb_sync), or when an exact value leaves the
32-bit range. Those differences are behaviour, not rounding. Errors are in
LSBs of each register's own format.

.. list-table:: Largest one-tick error over the three ctrl_random runs (4,367 of 4,500 ticks used)
   :header-rows: 1

   * - Registers
     - Format
     - Largest error
   * - Normalised raw words (all units)
     - Q12.20
     - 0.5 LSB
   * - Calibrated voltages and currents, Clarke, Park, errors
     - Q12.20
     - 3.3 LSB
   * - imb_cc damping term and voltage references
     - Q12.20
     - 9.6 LSB
   * - imb_cc omega times current (omega rounded to 14 fraction bits)
     - Q12.20
     - 42 LSB
   * - imb_sync DSOGI states, sequences, v+dq and v-dq, magnitudes
     - Q12.20
     - 23 LSB
   * - imb_sync omega, integrator, angles
     - Q12.20, Q4.28
     - 6.3 LSB
   * - imb_sync sin and cos for the next tick
     - Q2.16
     - 0.9 LSB
   * - imb_mod reciprocals of Vp and Vn
     - Q3.28
     - 3,800 LSB (1.4e-5)
   * - imb_mod vectors, phases and zero sequence
     - Q12.20
     - 16 LSB
   * - imb_mod duties
     - Q12.20
     - 31 LSB
   * - imb_mod compare values
     - clocks
     - 0.6

The largest Q12.20 error, 42 LSBs, is 4e-5 pu.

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
     - A 60-tick log written by the model passes, and twelve copies with one
       fault each (a flipped register, flag, compare value or sync flag bit,
       a missing record, a late tick, an unknown or short line, an empty
       file) fail with the expected message
   * - ``model_tuning``
     - The default gains against the 5 % overshoot limit at SCR 6, the
       resonant poles from SCR 2 to a stiff grid, and the bank reset values
   * - ``model_loop``
     - A 0.2 pu current step at SCR 6 with the integer model closing the loop
       around the plant of doc/tuning.rst, against the 5 % overshoot limit
   * - ``ctrl_random``
     - Three runs of 1,500 random ticks of imb_ctrl and imb_seq replayed
       through the integer model (below)

Control datapath harness
------------------------

``dv/tests/ctrl_random`` instantiates imb_ctrl as ``u_ctrl`` and imb_seq,
with the three banks driven directly and no imb_regs. An apex comes every
400 clocks (plus or minus 4) and the frame strobe 12 clocks after it, so a
run of 1,500 ticks takes 600,000 clocks instead of 7.5 million. The shared
tick logger writes ``tick.log`` in each run folder, and ``test.py`` replays
it through the integer model.

The frames come from a grid that moves in plausible ways: frequency drift
and steps between 45 and 55 Hz, phase jumps of up to a quarter turn, sags to
0.1 pu with up to 0.3 pu of negative sequence, currents up to 1.2 pu,
unbalanced and sagging half-links, channel offsets, OSR changes between 32
and 256, and a few fully random raw words. ``run`` toggles and the banks
change at random apexes. Bank words move by 5 % around their reset values,
and now and then by 50 % or to a random value, except the PLL gains, limits
and tick constants, which only take the small changes so that the PLL can
lock. Every change is kept inside the ranges that the unit specifications
allow. The harness sets ``lock_ticks`` to 40 and ``los_ticks`` to 200 so a
run can reach both flags. T_HALF changes only the compare scaling, and the
grid keeps the 62.5 us step, because the PLL bank is scaled for it.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed
     - Disturbance rate
   * - 1
     - 1
     - 30 %
   * - 2
     - 2
     - 100 %
   * - 3
     - 3
     - 300 %

A run fails on a cycle watchdog, a unit that does not finish within 480
clocks of F, a tick without exactly one done per unit and one shadow
request, an overrun or watchdog event of imb_seq, or a latency above 480
clocks.

.. list-table:: Results of ``make test-ctrl_random``
   :header-rows: 1

   * - Run
     - Ticks matching the model
     - Worst latency
     - Simulation speed
   * - 1
     - 1,500 of 1,500
     - 261 clocks
     - 339,000 clocks/s
   * - 2
     - 1,500 of 1,500
     - 261 clocks
     - 338,000 clocks/s
   * - 3
     - 1,500 of 1,500
     - 261 clocks
     - 316,000 clocks/s

The speed was measured on a machine shared with other builds and reached
540,000 clocks per second on a quieter one. A run takes under 2 s, and the
replay of all three runs, with the exact twin, about 30 s. Each of the
four sync flags (``locked``, ``loss_of_sync``, ``phase_jump`` and
``freq_clamp``) was set in some ticks of the three runs.
