Tuning
======

The reset values of the imb_cc and imb_outer banks are chosen on a
floating-point model of the whole control law at tick rate
(``dv/model/imb_model/ride.py``), closed around the plant of the testbench.
The model runs every case that the ride-through, limit and start-up
requirements name, and ``make test-model_ride`` runs them with the reset
values that it reads from ``rtl/pkg/imb_reg_cc.svh``, ``imb_reg_sync.svh`` and
``imb_reg_outer.svh``.

The values below hold for the control law of the architecture with the three
changes of `Control-law changes`_. With the law exactly as the architecture
states it, no gain set that was tried rides through the balanced-sag matrix
in the model (`What the model shows`_).

Reset values
------------

.. list-table::
   :header-rows: 1

   * - Word
     - Value
     - Reset word
     - Bank
   * - ``kp``
     - 1.25
     - 0x05000
     - imb_cc, Q3.14 (was 1.0)
   * - ``ki_ts``
     - 0.0015 (393 / 2^18)
     - 0x00189
     - imb_cc, Q0.18 (was 2^-10)
   * - ``k_ff``
     - 0.5
     - 0x02000
     - imb_cc, Q3.14 (unchanged)
   * - ``k_d``
     - 1.5
     - 0x06000
     - imb_cc, Q3.14 (was 2.0)
   * - ``x_dec``
     - 0.14 (L1 + L2)
     - 0x008F6
     - imb_cc, Q3.14 (unchanged)
   * - ``kp_n``
     - 1.25
     - 0x05000
     - imb_cc, Q3.14 (was 1.0)
   * - ``ki_ts_n``
     - 0.0015
     - 0x00189
     - imb_cc, Q0.18 (was 2^-10)
   * - ``k_track``
     - 0.00122 (``ki_ts`` / ``kp``)
     - 0x00014
     - imb_cc, Q3.14 (was 2^-10)
   * - ``KP_DC``
     - 1.0 pu current per pu (1.57 A/V on the DC side)
     - 0x04000
     - imb_outer, Q3.14 (was 0.30)
   * - ``KI_TS_DC``
     - 0.020 per outer tick
     - 0x051EC
     - imb_outer, Q0.20 (was 1.76e-3)

The PLL gains of imb_sync keep their reset values (15 Hz, critically damped).
A 25 Hz PLL, the fastest that the format of ``ki`` allows, was tried and
rode through fewer cases. The DDSRF filter words and ``int_max`` and
``out_max`` are unchanged.

imb_mod needs two new words, given here in real units:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Import reserve (q voltage that a request drawing active power into the link keeps)
     - 0.30 pu
   * - Bound of the damping magnitude
     - 0.10 pu

Loop model
----------

The model works in per unit of the testbench bases (563.4 V, 1,183 A, 1 MVA)
and steps once per tick.

* Plant. The LCL filter, the Thevenin grid at X/R 10 and the series
  resistances of doc/testbench.rst are stepped exactly over each tick with
  the converter voltage held and the grid source turning. A sag sets the
  retained voltage of each phase and one phase jump, as the sag generator of
  the testbench does. The DC link is 5 mF with the testbench's PV curve
  (Isc 500 A, Voc 1,200 V, Vk 20 V in the outer cases) and an optional
  resistive load.
* Converter. The converter is averaged: the voltage that imb_mod applies is
  the converter voltage for the whole tick, with no switching ripple, no
  dead time and equal half-links. With the gates off the converter current
  is held at zero, so the diodes never conduct.
* Delay. The sample of tick k is taken at the apex, and its voltage is
  applied over the whole of tick k+1 and turned by the modulation angle
  theta + 1.5 omega Ts, which gives the 94 us of the design.
* Control. imb_sync is the DSOGI and SRF-PLL of doc/sync.rst with its flags,
  imb_cc the dual-sequence controller of doc/cc.rst with DDSRF decoupling,
  feedforward, damping, back-calculation against the per-axis difference of
  imb_mod, the preset while the gates are off and the integrator move at a
  ``k_ff`` change. imb_outer is the real-number model of doc/outer.rst from
  ``dv/model/imb_model/outer.py``, run every fourth tick with its references
  used from the next tick. Everything is in real numbers, so rounding is
  left out.
* Faults. The stage trips when a current channel passes 2.81 pu or a voltage
  channel 1.875 pu (240/256 of full scale, the reset saturation level of
  imb_sdm), on loss of sync, and on the supervisor's TRIP.

Note that the plant of the testbench ties the star point of the filter
capacitors to the grid neutral in its equations, although doc/testbench.rst
calls the star point floating. An unbalanced sag therefore drives a
zero-sequence current through L2, the grid and L1 that no controller can see
or change. The model keeps it as a separate set of states: 0.69 pu for phase
a at 0.3 pu and b at 0.7 pu, and 1.10 pu for phase a at 0.1 pu, at SCR 6. It
adds to every phase current that the channels and the protection see, but
not to the sequence figures below.

Control-law changes
-------------------

Three changes to the law of the architecture are needed. Without the first or
the third, four of the eighteen cases of the search that pass with all three
fail. With the d priority of the architecture in place of the second, the
balanced sags do not ride through.

#. Damping without the fundamental (imb_cc). The damping term is formed as

   ``damp = k_d (ig - ic + j omega(k-1) C_F (v+ab - v-ab))``

   in alpha-beta, where v+ab and v-ab are the DSOGI sequence outputs of
   imb_sync of the same tick and C_F is the filter capacitance (0.05 pu).
   The added term is the capacitor current at the fundamental, so only the
   resonance remains in the damping term. It needs one word (C_F, or
   ``k_d`` C_F = 0.075 as one product) and four products, and it can run in
   the decoupling steps, after imb_sync has exported its sequences.
#. Limit of the positive vector (imb_mod). With VLIM+ as the architecture
   defines it, a request outside VLIM+ is limited in this order:

   * q of a request that draws active power into the link (q < 0) keeps up
     to the import reserve, ``q_keep = -min(-q, reserve, VLIM+)``, and
     ``q_keep`` = 0 otherwise,
   * d keeps up to the grid voltage, ``floor = min(max(d, 0), v+d,
     sqrt(VLIM+^2 - q_keep^2))``, with v+d the positive d voltage of imb_sync,
   * q is cut to ``sqrt(VLIM+^2 - floor^2)``,
   * d is then raised from ``floor`` towards its request, up to
     ``sqrt(VLIM+^2 - q^2)``.

   The radial backstop and the per-axis differences fed back to imb_cc are
   unchanged. The change keeps the two square roots of the architecture and
   adds one comparison with v+d.
#. Negative-sequence share of VLIM (imb_mod). The magnitude taken from VLIM
   is that of the negative output without its proportional term,
   ``|v- - kp_n p-|`` (integrator, feedforward and decoupling), instead of
   ``|v-|``. imb_cc can export that vector beside v-.

What the model shows
--------------------

The causes below were found by running the cases with three laws: the law
before the change (angle-keeping limit, integrators at zero while stopped,
old gains), the law as the architecture states it, and the law with the
changes above.

.. list-table::
   :header-rows: 1

   * - Failure
     - What the model showed
   * - ``top_windup``, ``top_nseq_windup``: id drifts along the limit
     - The previous law reproduces it: id drifts to 0.72 pu while iq -0.8 pu
       is held at the limit on 2 x 540 V, and the current is not within
       20 % after 120 ticks. The drift is not cured by any of the three laws
       (0.64 to 1.3 pu with the new values). The error of a reactive
       reference drives the q voltage through ``kp``, and q sets the active
       current. In the first hold the import reserve keeps 0.3 pu of that q,
       because it looks like a request to import. Applying the reserve and
       the q priority to q without its proportional term brings the first
       hold to 0.10 pu, but in the second hold, which starts at -0.93 pu, id
       still drifts to 0.96 pu with an ideal PLL as well. This case stays
       open.
   * - ``top_sup_trip``: inrush at a restart
     - With the integrators at zero and half feedforward, an enable on a
       live grid draws 0.50 pu in the first 20 ms. With the preset it is
       0.05 pu, the capacitor current.
   * - ``top_nseq_zero``, ``top_nseq_limit``: trip in an unbalanced sag
     - Not reproduced. With the previous law the averaged model rides
       through both sags with K_NEG 0 and 2.5 at SCR 6 and 3, and ``|I-|``
       is 0.041 and 0.059 pu at 40 ms and 0.016 and 0.021 pu at 100 ms.
       The trip at the top level therefore comes from something the model
       leaves out. The zero-sequence current of the testbench plant (up to
       1.1 pu on top of the phase current) and the diodes are the first
       candidates.
   * - ``top_outer_windup``: slow link near the open-circuit voltage
     - Reproduced. With ``KP_DC`` 0.30 and ``KI_TS_DC`` 1.76e-3 the link
       moves from 1,192 V to 1,182 V in 1,100 ticks. The PV source changes
       by 12 A/V there, and the integrator alone has to move the export by
       0.25 pu. With the new values the link is within 2 % after 565 ticks.
   * - Half feedforward and a 65 ms integrator
     - A grid-voltage change that the feedforward does not carry is left to
       the integrator. The 5 % step overshoot limits ``ki_ts`` to about
       0.0015 at ``k_ff`` 0.5 (52 ms), and ``k_ff`` 1.0 gives 8 to 13 %
       because the feedforward of the filtered capacitor voltage returns the
       drop of the current on L2 and the grid with the DSOGI lag. The sags
       ride through with the feedforward at 0.5 once the limit is changed.
   * - The law as the architecture states it
     - 2 of 26 cases pass with the new values and 1 with the old ones. A
       step of the active-current reference puts ``kp ed`` into d. Once d
       reaches VLIM+, the d priority cuts q to nearly zero, id cannot
       follow, ed grows and d stays clipped. With a PV link the stage then
       imports and the link runs to 2.1 kV (bring-up, every sag recovery).
       The damping term carries 0.1 pu at the fundamental (``k_d`` times
       the capacitor current), which the reservation takes from VLIM+, and
       the DDSRF cross terms swing the proportional part of v- by up to
       0.4 pu in a positive-sequence transient.

Search
------

You can repeat the search below with::

   cd dv/model
   python3 -m imb_model.tuning --ride

It first steps the current reference by 0.2 pu at SCR 6 on a stiff link of
2 x 1.2 pu with ``kp_n`` = ``kp``, ``ki_ts_n`` = ``ki_ts`` and ``k_track`` =
``ki_ts`` / ``kp``:

.. list-table::
   :header-rows: 1

   * - ``kp``
     - ``ki_ts``
     - Overshoot at ``k_ff`` 0.5, 0.75, 1.0
   * - 1.0
     - 0.001
     - 4.2 %, 5.3 %, 8.2 %
   * - 1.0
     - 0.002
     - 6.9 %, 8.2 %, 9.5 %
   * - 1.25
     - 0.001
     - 3.4 %, 6.5 %, 10.1 %
   * - 1.25
     - 0.0015
     - 4.3 %, 6.1 %, 9.9 %
   * - 1.25
     - 0.002
     - 5.5 %, 6.2 %, 9.8 %
   * - 1.25
     - 0.003
     - 8.0 %, 8.8 %, 9.8 %

``kp`` 1.25 rises to 90 % in 17 ticks against 24 for 1.0. ``ki_ts`` 0.0015 is
the strongest integrator that keeps the overshoot within 5 %. ``k_d`` 1.5
keeps the LCL resonance damped from SCR 2 to a stiff grid (largest resonant
pole 0.93 on a stiff grid in the loop model of ``loop.py``), where 1.0
reaches 0.99.

It then runs the three DC-link cases over ``KP_DC`` and ``KI_TS_DC``:

.. list-table::
   :header-rows: 1

   * - ``KP_DC``
     - ``KI_TS_DC``
     - IMAX release, ticks to 2 %
     - Bare-capacitor sag, ticks to 2 %
     - Night start, link at the end
   * - 0.30
     - 0.00176
     - more than 1,100
     - more than 1,100
     - 1,111 V
   * - 0.30
     - 0.02
     - 584
     - 1,081
     - 1,136 V
   * - 0.60
     - 0.03
     - 392
     - 451
     - 1,128 V
   * - 1.0
     - 0.02
     - 565
     - 579
     - 1,132 V
   * - 1.0
     - 0.03
     - 382
     - 524
     - 1,175 V

``KP_DC`` 1.0 with ``KI_TS_DC`` 0.02 was chosen over 0.6 with 0.03 for the
larger proportional share on the bare capacitor, where the loop crosses over
near 300 rad/s.

Results
-------

Measured by ``make test-model_ride`` with the reset values above, the two
imb_mod words and the changed law. Peak is the largest ``|I+| + |I-|`` over
two grid cycles from two cycles after the onset. A case at SCR 3, and a
balanced case at 0.2 pu, is reported and not required.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Figures
   * - Current step 0.2 pu, SCR 6
     - pass
     - overshoot 4.3 %, 90 % after 17 ticks, no limit
   * - Balanced sags 0.8, 0.5 pu at SCR 3, 6, 12
     - pass
     - peak 0.67 to 1.04 pu, lowest link 985 V
   * - Balanced sag 0.2 pu at SCR 3 and 6
     - pass
     - peak 0.95 and 1.01 pu, link up to 1,621 V at SCR 6
   * - Balanced sag 0.2 pu at SCR 12
     - miss (reported)
     - trip on voltage-channel saturation 61 ticks after the onset
   * - a 0.3, b 0.7 pu, 30 degrees, SCR 6, K_NEG 0
     - pass
     - peak 0.82 pu, ``|I-|`` 0.023 pu at 40 ms, 0.007 pu at 100 ms
   * - a 0.1 pu, 25 degrees, SCR 6, K_NEG 0
     - pass
     - peak 0.78 pu, ``|I-|`` 0.036 pu at 40 ms, 0.011 pu at 100 ms
   * - a 0.3, b 0.7 pu, 30 degrees, SCR 6, K_NEG 2.5
     - pass
     - peak 0.97 pu, link up to 2,049 V after the sag
   * - a 0.1 pu, 25 degrees, SCR 6, K_NEG 2.5
     - fail
     - trip on voltage-channel saturation in the recovery, link at 2,118 V
   * - Unbalanced sags at SCR 3, K_NEG 0
     - pass
     - peak 0.79 and 0.76 pu, ``|I-|`` at most 0.034 pu at 40 ms
   * - Unbalanced sags at SCR 3, K_NEG 2.5
     - miss (reported)
     - trips on voltage-channel saturation in the recovery
   * - IMAX 0.3 to 1.0 pu near the PV open-circuit voltage
     - pass
     - link 1,186 V at the release, within 2 % after 565 ticks (bound 990)
   * - 0.5 pu sag on the bare capacitor
     - pass
     - link 1,021 to 1,368 V, within 2 % after 579 ticks
   * - Vector limit and recovery
     - fail
     - id drifts by 0.64 and 1.3 pu along the limit, not within 20 % after
       120 ticks
   * - Gate enable on a live grid
     - pass
     - peak grid current 0.051 pu in 20 ms
   * - Night start, bare capacitor, Q_REF -0.5 pu
     - pass
     - link from 976 V to 1,132 V, never below its start, up to 1,356 V
   * - ``k_ff`` 0.5 to 1.0 and back at 1 pu export
     - pass
     - worst current error 0.003 pu
   * - Droop, grid at 1.05 and 0.95 pu
     - pass
     - iq 0.079 and -0.063 pu against the droop within 0.1 %
   * - Overmodulation, VDC_REF lowered to 1.7 pu with a 10 ohm load
     - pass
     - limit in 1,682 ticks, peak 0.24 pu, tracking within 0.007 pu after
       the limit

The test takes about 30 s on two cores. Two required cases fail, so the test
is on the known-issues list.

Note that the model figures are a design aid and were not measured on the
chip. The changes of `Control-law changes`_ are not in the RTL or in the
integer model, so the top-level tests still run the law of the architecture
with these reset values.

Simplified current loop
-----------------------

``make test-model_tuning`` checks the positive-sequence loop of
``dv/model/imb_model/loop.py`` (ideal PLL, feedforward of the voltage at the
point of connection) with the reset values of imb_cc. It gives an overshoot
of 2.5 % at SCR 6 and a largest resonant pole of 0.78 at SCR 2 and 0.93 on a
stiff grid. ``make test-model_loop`` closes the same plant around the
bit-exact model of imb_sync, imb_cc and imb_mod with its own copy of the
banks, which still carries the gains before this change.
