Tuning
======

The reset values of the imb_cc, imb_sync, imb_outer and imb_mod banks are
tried on a floating-point model of the whole control law at tick rate
(``dv/model/imb_model/ride.py``), closed around the plant of the testbench,
where 26 of the 36 required cases pass (``make test-model_ride``,
`Results`_).
The model runs every case that the ride-through, limit and start-up
requirements name, and ``make test-model_ride`` runs them with the reset
values that it reads from the register package (``rtl/pkg/imb_reg_*.svh``).

The values below hold for the law of `Control law`_ with the feasible
references of `Feasible references`_, which the design builds: the vector
limit of imb_mod moves a positive request towards the anchor of imb_cc, and
the cut of imb_cc works on the source voltage seen through a programmable
grid impedance. VLIM' of the cut is built from a link hold and two filtered
shares. With that law 27 of the 37 required cases pass in the model
(`Results`_).

Reset values
------------

Of the existing words only the DC-link gains of imb_outer change, and the
feasible references bring new words (below). The current-loop gains keep
their values, because no faster integrator keeps the step overshoot within
5 % (`Search`_) and the ride-through cases pass without one.

.. list-table::
   :header-rows: 1

   * - Word
     - Value
     - Reset word
     - Bank
   * - ``kp``
     - 1.0
     - 0x04000
     - imb_cc, Q3.14 (unchanged)
   * - ``ki_ts``
     - 0.000977 (2^-10)
     - 0x00100
     - imb_cc, Q0.18 (unchanged)
   * - ``k_ff``
     - 0.5
     - 0x02000
     - imb_cc, Q3.14 (unchanged)
   * - ``k_d``
     - 2.0
     - 0x08000
     - imb_cc, Q3.14 (unchanged)
   * - ``x_dec``
     - 0.14 (L1 + L2)
     - 0x008F6
     - imb_cc, Q3.14 (unchanged)
   * - ``KP_DC``
     - 1.3 pu current per pu (2.04 A/V on the DC side)
     - 0x05333
     - imb_outer, Q3.14 (was 1.0, and 0.30 before)
   * - ``KI_TS_DC``
     - 0.120 per outer tick
     - 0x1EB85
     - imb_outer, Q0.20 (was 0.020, and 1.76e-3 before)

``kp_n``, ``ki_ts_n``, ``k_track``, the DDSRF filter words, ``int_max``,
``out_max`` and the PLL gains of imb_sync (15 Hz, critically damped) keep
their reset values. A 25 Hz PLL, the fastest that the format of ``ki``
allows, was tried and rode through fewer cases.

``c_f`` of the imb_cc bank is the filter capacitance, 0.05 pu. The import
reserve of imb_mod (``RESERVE``) is no longer used by the law, because the
cut already carries the import of the DC-link loop.

The words of the feasible references are chosen on the same model, with
the reasons given in `Feasible references`_ and `Lag of the cut`_. Their
formats are those of the imb_cc coefficient bank and the outer-loop registers.

.. list-table::
   :header-rows: 1

   * - Word
     - Value
     - Bank
     - Reason
   * - ``r_ss``
     - 0.005 pu
     - imb_cc
     - Series resistance R1 of the converter-side inductor
   * - ``r_g``, ``x_g``
     - 0
     - imb_cc
     - Grid impedance Z_g of the rule. 0 gives the rule on the filter
       voltage. Set them to the grid impedance, or let the grid-impedance
       estimator write them
   * - ``v_margin``
     - 0.014 pu
     - imb_cc
     - Costs 0.10 pu of current (``v_margin`` / ``x_dec``)
   * - ``k_damp_lpf``
     - 2^-5 per tick (2 ms)
     - imb_cc
     - Low-pass of the damping share in VLIM', in both directions. 2^-6
       also passes the start at zero reference but lets the high-grid hold
       trip, and 2^-4 brings back the inrush of the restart (`Search`_)
   * - ``k_vn_lpf``
     - 2^-8 per tick (16 ms)
     - imb_cc
     - Low-pass of ``|v-dq|`` in VLIM'
   * - ``k_cut_lag``
     - 2^-6 per tick (4 ms)
     - imb_cc
     - Converges at SCR 3 and SCR 2 with Z_g at 0 (`Lag of the cut`_)
   * - ``i_floor``
     - 0.04 pu
     - imb_outer
     - Twice the least floor that holds the night run on a 1,400 V link
   * - ``REF_STEP``
     - 2^-4 pu (0.0625 pu)
     - imb_outer
     - Above the move of Iq+ by droop or by the recovery ramp in one outer
       tick, below a set-point step

The model reads each of these words from the register package by its field
name and keeps the value above where the package does not hold it yet.
``make test-model_ride`` prints the source of each.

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
  feedforward, damping and back-calculation. imb_outer is the real-number
  model of doc/outer.rst from ``dv/model/imb_model/outer.py``, run every
  fourth tick with its references used from the next tick. Everything is in
  real numbers, so rounding is left out.
* Faults. The stage trips when a current channel passes 2.81 pu or a voltage
  channel 1.875 pu (240/256 of full scale, the reset saturation level of
  imb_sdm), on loss of sync, and on the supervisor's TRIP.

The circuit has three wires, so a zero-sequence grid voltage drives no
current in the model or in the testbench plant. An earlier plant tied the
star point of the filter capacitors to the grid neutral in its equations,
which drove up to 1.1 pu of zero-sequence current in the unbalanced sags and
explained the trips at the top level that the model did not show.

Control law
-----------

The law keeps the structure of the Modulator page: the damping term and the
negative sequence are taken from VLIM first, the positive vector is limited
within the rest (VLIM+), a radial backstop limits the total, imb_cc
back-calculates its positive-frame integrators against the per-axis
differences, every integrator is preset to (1 - ``k_ff``) v-dq while the
gates are off, and a ``k_ff`` change moves the integrators by (old - new)
``k_ff`` v-dq. Three parts of it were set on this model:

#. Limit towards the anchor (imb_mod). A positive request v+ outside VLIM+
   is moved to the point where the segment from the anchor v_a of imb_cc
   to v+ crosses VLIM+. With ``w = v+ - v_a`` and ``b = Re(v_a conj(w))``
   the point is ``v_a + t w`` with

   ``t = (-b + sqrt(b^2 - |w|^2 (|v_a|^2 - VLIM+^2))) / |w|^2``.

   An anchor outside VLIM+ is first scaled radially onto it (a_s), and the
   segment then starts from a_s, so ``t = (sqrt(b^2) - b) / |w|^2`` with
   ``b`` taken from a_s, and t is at most 1. The point therefore moves
   smoothly as the anchor crosses the circle, where taking the scaled anchor
   itself as the point would jump by up to the diameter of VLIM+. This
   replaces the d priority up to the grid voltage and the import reserve of
   the earlier law.
#. Negative-sequence share without the proportional term (imb_mod). The
   magnitude taken from VLIM is that of v- without ``kp_n`` times its error
   (``vbase_nd``, ``vbase_nq`` of imb_cc).
#. Damping without the fundamental (imb_cc). The damping term is

   ``damp = k_d (ig - ic + j omega(k-1) C_F (v+ab - v-ab))``

   in alpha-beta, with the DSOGI sequences of imb_sync of the same tick.
   The added term is the capacitor current at the fundamental, so only the
   resonance remains.

Feasible references
-------------------

The model makes the positive-sequence references feasible in imb_cc before
the PI, as the Current control page specifies. Every quantity of the rule is of the
previous tick, except the references. The source voltage is

``v_s = v+dq(k-1) - Z_g f+(k-1)``,

where f+ is the DDSRF-filtered positive grid current and
``Z_g = r_g + j x_g``. With ``Z = r_ss + j x_dec + Z_g`` the rule forms
``v* = v_s + Z i*``. Where ``|v*|`` exceeds VLIM', v* is scaled onto VLIM'
(v_p) and the target becomes ``i_f = (v_p - v_s) / Z``, otherwise
``i_f = i*``. The reference in use u follows i_f through the lag,
``u = u(k-1) + k_cut_lag (i_f - u(k-1))``, while the cut acts and on the way
back until both axes are within 2^-7 pu of i_f. It is then bounded by
``IMAX - |I-|``, with ``cut_ilim`` set where both limits acted, and imb_cc
exports the anchor ``v_a = v_s + Z u``. While the gates are off the lag is
bypassed, so that the enable starts from the cut of its own references.

VLIM' is built from a hold of VLIM, the filtered ``|v-dq|`` of imb_sync
and the filtered damping share of imb_mod, all of the previous tick:

``hold = min(VLIM(k-1), max(hold + 2^-14, VLIM(k-1) - 2^-5))``,

``n_f = n_f + k_vn_lpf (|v-dq|(k-1) - n_f)``,

``damp_f = damp_f + k_damp_lpf (s_d(k-1) - damp_f)``,

``VLIM' = max(0, hold - n_f - damp_f - v_margin)``.

The hold falls with the link at once, jumps up to 2^-5 pu (0.031 pu) below a
raised link, and rises through the rest at 2^-14 pu per tick. Both constants
are fixed in imb_cc. The band lies above the 100 Hz ripple of VLIM in an
unbalanced sag (about 0.025 pu peak to peak in ``cut_export_unbal``), so the
hold stays at the bottom of the ripple, while the cut of ``overmod_sag``
still clears 196 ticks after the link reference returns (bound 990). While
the gates are off, ``hold`` is loaded with VLIM of the previous tick and
``damp_f`` is cleared, because the damping term is not applied then and the
LC ring after a trip must not count. ``n_f`` is filtered in every tick, because
``|v-dq|`` is the grid's.

Each share enters through a low-pass because the damping share of a sag
onset (0.27 pu) or of a gate enable (0.5 to 0.8 pu), taken at once, cuts the
single-phase sag from its third tick, drives the restart to 0.75 pu of
inrush and lifts the night run on a 1,400 V link to 1,480 V. imb_mod's
negative share taken at once passes those cases, but with the filtered
damping share it leaves about 0.09 pu of ``|I-|`` in ``nseq_recover`` 40 ms
after the sag (bound 0.08), where the filtered ``|v-dq|`` leaves 0.043 pu.

In a balanced steady state both filters settle to the shares of imb_mod
and VLIM' lies ``v_margin`` below VLIM+. A rising share reaches VLIM' only
through its filter, and with negative-sequence current flowing s_n exceeds
``|v-dq|``, so an assertion on VLIM' must allow

``VLIM'(k) <= VLIM+(k) + max(0, VLIM(k-1) - VLIM(k)) + max(0, s_n(k) - n_f(k)) + max(0, s_d(k) - damp_f(k))``.

``cut_hold_top`` and ``cut_highgrid_top`` check over the whole hold only the
one-tick rise of the shares and the fall of VLIM, and that check fails in 9
and 22 ticks of their holds.

imb_outer holds its DC-link integrator and its recovery ramp where a step
would push further into a cut, keeps ``i_floor`` out of the reactive share,
takes the active remainder from its new iq+ plus the cut of the tick, and
skips the clamp of the DC-link integrator in an outer tick in which iq+,
``|I-|`` or ``IMAX`` moves by more than ``REF_STEP``, as ``OuterFloat``
does.

The expected current of a case whose reference is infeasible is worked out
by ``rule_current`` in ``ride_cases.py`` from the plant's values alone: the
grid source and its impedance at X/R 10, L1, L2 and the resistances of the
filter, the link voltage, and the programmed Z_g, ``v_margin`` and
``k_lim``. Both shares are zero in a steady balanced state, so VLIM' is
``k_lim V_link - v_margin`` there. The filter voltage is the source plus the
drop of the grid current on the line, taken in the frame of that voltage as
the PLL aligns it, and the fixed point of the rule is found by a damped
iteration.

Lag of the cut
~~~~~~~~~~~~~~

With Z_g below the grid's the rule feeds back on itself: the cut current
moves v+dq by the line reactance times its change. ``CutLoop`` in
``loop.py`` closes the current loop of `Simplified current loop`_ with the
rule and its lag in front of it, the DSOGI on the filter voltage and the
first-order filter of i+, and linearises it around the fixed point of the
rule for the hold reference of 0.8 - j0.5 pu on a VLIM' of 1.093 pu. The
table gives the largest radius of the modes in which the reference in use
takes part. A radius of one or more does not converge.

.. list-table:: Mode radius of the rule (``python3 -m imb_model.tuning --cut-loop``)
   :header-rows: 1

   * - SCR, Z_g
     - 2^-1
     - 2^-2
     - 2^-3
     - 2^-4
     - 2^-5
     - 2^-6
     - 2^-7
   * - 1.5, 0
     - 0.9998
     - 1.0006
     - 1.0014
     - 1.0013
     - 0.9991
     - 1.0000
     - 0.9994
   * - 2, 0
     - 0.9978
     - 0.9987
     - 0.9998
     - 1.0000
     - 0.9975
     - 0.9979
     - 0.9977
   * - 3, 0
     - 0.9934
     - 0.9947
     - 0.9963
     - 0.9970
     - 0.9953
     - 0.9939
     - 0.9948
   * - 6, 0
     - 0.9806
     - 0.9822
     - 0.9860
     - 0.9895
     - 0.9903
     - 0.9890
     - 0.9913
   * - 12, 0
     - 0.9816
     - 0.9817
     - 0.9824
     - 0.9851
     - 0.9874
     - 0.9882
     - 0.9905
   * - 6, grid
     - 0.9851
     - 0.9853
     - 0.9856
     - 0.9863
     - 0.9875
     - 0.9887
     - 0.9889
   * - 3, grid
     - 0.9860
     - 0.9862
     - 0.9865
     - 0.9871
     - 0.9879
     - 0.9886
     - 0.9859

The plain relaxation bound, ``k_cut_lag (1 + loop gain) < 2``, does not
describe this loop. The current loop and the DSOGI make the feedback slow,
so the worst gains lie near 2^-3 and 2^-4, where the lag matches their time
constants, and every gain from 2^-1 to 2^-7 converges at SCR 3. The reset
value 2^-6 converges at SCR 3 with a time constant of 164 ticks and still
converges at SCR 2, which is the margin. ``make test-model_tuning`` checks
both points with the reset word (radius 0.9939 and 0.9979). The modes stay
slow, because the PI integrator of 2^-10 takes part in them, and the model
has an ideal PLL and no vector limit, so the table is a bound on the rule
alone. The ride-through model with the whole law (`Results`_) did best with
2^-6 of the gains tried.

What the model shows
--------------------

The cases were first run with four laws, the reset values of that time and
the three-wire plant: the law before the change (angle-keeping limit,
integrators at zero while stopped), the plain d priority of the first form
of the change, the d priority up to the grid voltage that preceded the
limit towards the anchor, and the angle-keeping limit with the preset, the
``k_ff`` move and the damping without its fundamental.

.. list-table::
   :header-rows: 1

   * - Law
     - Cases passed (of 26)
     - Cases that fail
   * - Before the change
     - 23
     - vector limit and recovery, gate enable, ``k_ff`` commit
   * - Plain d priority
     - 2
     - the step, every sag, the bare-capacitor sag, the vector limit, the
       night start, the ``k_ff`` commit, droop and overmodulation
   * - d priority up to the grid voltage, negative sequence in phase with
       v-dq
     - 22
     - vector limit and recovery, phase a at 0.1 pu with K_NEG 2.5 at SCR 6,
       both unbalanced sags with K_NEG 2.5 at SCR 3 (reported)
   * - d priority up to the grid voltage, negative sequence turned by -90
       degrees (`K_NEG and the DC link`_)
     - 25
     - vector limit and recovery
   * - Angle-keeping limit with the preset and the damping of item 3
     - 25
     - vector limit and recovery

The counts above were taken with the first 26 cases, before the night start
got the settling bound of its top-level test and before the restart and the
commit after a step were added.

These laws are not in the tree. With the feasible references and the d
priority up to the grid voltage the model passed 24 of 30 required cases.
With the law of `Control law`_ and `Feasible references`_ it passes 26 of
the 36 required cases of `Results`_, six of which are new. Without the cut
the case of ``top_nseq_recover`` trips on current saturation and the case
of ``top_overmod_sag`` tracks within 0.071 pu (bound 0.05), as at the top
level.

Earlier designs failed the top-level tests below. Of them only
``top_windup`` is still on the known-issues list. The model showed the
following.

.. list-table::
   :header-rows: 1

   * - Failure
     - What the model showed
   * - ``top_windup``, ``top_nseq_windup``: id drifts along the limit
     - Reproduced, and not cured by any of the four laws. With iq -0.8 pu
       held at the limit on 2 x 540 V, id drifts to 0.63 pu, and after a
       reference of zero to 1.05 pu. The current is not within 20 % of the
       step 120 ticks after either release. ``k_track`` from 0.004 to 0.25
       changes the drift by less than 0.1 pu. In the model d is cut near the
       voltage that the capacitive current needs, and only d moves id, so
       nothing controls id while d is cut. The q voltage that the import
       reserve keeps at first (-0.3 pu) drives id negative, and the
       decoupling term ``omega x_dec id`` of the q axis then holds whatever
       id has been reached, so id keeps drifting along the limit. Once q is
       no longer cut (after about 45 ticks) its tracking term is zero, which
       is why ``k_track`` changes little. This case stays open. Note
       that these runs released the limit with a link of 1,200 V, whose
       limit of 1.23 pu is below the 1.24 pu that -0.8 pu needs at SCR 6,
       so that release could not clear the limit. The case now releases
       with 1,360 V (`Results`_).
   * - ``top_sup_trip``: inrush at a restart
     - Reproduced. With the integrators at zero and half feedforward, an
       enable on a live grid draws 0.50 pu in the first 20 ms. With the
       preset it is 0.05 pu, the capacitor current.
   * - ``top_nseq_zero``, ``top_nseq_limit``: trip in an unbalanced sag
     - Not reproduced. With the law and the gains before the change the
       averaged model rides through both sags with K_NEG 0 and 2.5, and
       ``|I-|`` is 0.041 and 0.059 pu at 40 ms. The trip at the top level
       came from the zero-sequence current of the testbench plant (up to
       1.1 pu on top of the phase current), whose equations tied the filter
       star to the grid neutral. The plant is now a three-wire circuit.
   * - ``top_outer_windup``: slow link near the open-circuit voltage
     - Reproduced. With ``KP_DC`` 0.30 and ``KI_TS_DC`` 1.76e-3 the link
       moves from 1,192 V to 1,182 V in 1,100 ticks. The PV source changes
       by 12 A/V there, and the integrator alone has to move the export by
       0.25 pu. With 1.0 and 0.020 the link was within 2 % after 563 ticks
       in the model and after 570 ticks in ``make test-top_outer_windup``,
       which then passed. With the reset values it is within 2 % after 97
       ticks in the model and after 98 ticks at the top level.
   * - The plain d priority
     - A step of the active-current reference puts ``kp ed`` into d. Once d
       reaches VLIM+, the d priority cuts q to nearly zero, id cannot follow,
       ed grows and d stays clipped. With a PV link the stage then imports
       and the link runs to 2.1 kV (bring-up to 0.55 pu export, every sag
       recovery). The import reserve also keeps the q that the error of a
       reactive reference produces through ``kp``, which imports in the
       windup case. The damping term carries 0.1 pu at the fundamental,
       which the reservation takes from VLIM+, and the DDSRF cross terms
       swing the proportional part of v- by up to 0.4 pu in a
       positive-sequence transient. These effects are the reasons for items
       2 and 3 of `Control law`_ and for the d priority that item 1 replaced.
   * - Half feedforward and a 65 ms integrator
     - A grid-voltage change that the feedforward does not carry is left to
       the integrator. The 5 % step overshoot allows ``ki_ts`` of about
       0.001 at ``k_ff`` 0.5, and ``k_ff`` 1.0 gives 10 to 13 % because the
       feedforward of the filtered capacitor voltage returns the drop of
       the current on L2 and the grid with the DSOGI lag. With the law that
       is built the sags ride through and ``|I-|`` meets the bounds of doc/cc.rst
       with the integrator as it is.

The single-phase sag from 1 pu export (phase a at 0.1 pu, SCR 6, ``K_NEG``
0) passed 1.1 ``IMAX`` with the cut idle. With ``k_ff`` 0.5 the positive
integrators carry half of the fall of v+d, so id+ runs above its reference
while ``|ref|`` is at ``IMAX``, and the negative integrators leave about
0.05 pu of ``|I-|`` that the limit of imb_outer did not count. The limit now
counts the measured ``|I-|`` in SAG and RECOVERY (Outer loop and
ride-through supervisor, Controller). In ``make test-model_ride`` the
peak phase current of the case falls from 1.096 to 1.038 pu (instantaneous
1.130 to 1.052 pu), and the balanced sags to 0.5 and 0.2 pu at SCR 6 and 12
lose 0.002 to 0.023 pu of peak current while their lowest link rises by 29
to 70 V. In the reported SCR 3 sag to 0.2 pu the instantaneous peak rises
from 1.050 to 1.070 pu. Counted in NORMAL as well, the measured ``|I-|``
fails the night run at the import floor. At the top level the case peaks at
1.056 pu (``make test-top_cut_sag1ph``, bound 1.1 pu).

Link steps into the cut
-----------------------

``cut_hold_top`` and ``cut_highgrid_top`` repeat the stimuli of
``top_cut_hold`` and ``top_cut_highgrid`` on the model: the same host
references, ramp, settling and link steps, on a stiff link at SCR 6, with
Z_g set to the impedance of the grid. Like those tests they judge every
tick against the rule applied to the filter voltage, the grid current and
the link of that tick, in the frame of the filter voltage. The hold lasts
200 ticks and is judged from tick 80, within 0.05 pu of the rule, with the
means of ticks 80 to 89 and 190 to 199 within 0.02 pu of each other. The
earlier bound, within 0.05 pu from tick 10, was beyond the plant.
``python3 -m imb_model.reach --earliest``, run from ``dv/model``, searches the
converter voltage of every tick within VLIM of its link, with full knowledge
of the plant, against the fixed point of the rule with the Z_g of each test.
It keeps the current within 0.05 pu of the rule from hold tick 11 in the hold
(0.070 pu at best from tick 10) and from hold tick 0 at the high grid, where
it already moves the current during the ramp. Both come to the rule itself
by tick 80, in a few seconds of search. The search is local, so these
figures are not a proof, but the bound of tick 80 is within the reach of the
plant and the misses below are those of the law.

The limit towards the anchor removes the second equilibrium of the d
priority (q cut to zero while d stays at VLIM+), and the current no longer
drifts away for good. It still misses both cases, by 0.334 pu in the hold and
0.434 pu at the high grid in ``make test-model_ride`` (0.148 pu with the
damping share taken into VLIM' at once, on an earlier tree). In the hold the flowing current of 0.8 - j0.5 pu
needs 1.16 pu of converter voltage, and VLIM falls to 1.107 pu in one tick,
so the current must leave its point at once, whatever the control does.
The reference in use reaches the rule after about 100 ticks. The current
then has to move back outwards, and the limit leaves only the margin
between VLIM' and VLIM+ (about 0.015 pu) to steer it in that direction, so
it orbits along VLIM+ and settles on the rule only after about 350 ticks.
A larger ``v_margin``, a faster lag, a larger ``k_track`` or ``k_ff`` 1.0
were tried on the model and none came within 0.26 pu in the hold. The same
mechanism sets the figures of the Z_g cases in `Results`_.

A later search on a scratch copy of the model tried a steering radius of
0.02 to 0.2 pu inside VLIM+ for the anchor, a faster lag while the cut
grows, anchors damped by the current error, and other tracking and PI
gains. None passed any of the six holds without failing a case that passes
now. With the voltage limit removed altogether, the hold still misses by
0.075 pu (drift 0.110 pu), the high grid fails its drift bound (0.033 pu) and
the hold at SCR 3 with Z_g = 0 misses by 0.636 pu. The inputs of the cut
share the cause with the limit: in the hold ``|v+|`` of the DSOGI runs up to
0.06 pu above the filter voltage for about 100 ticks, the PLL frame swings
by up to 12 degrees, and the filtered damping share keeps VLIM' 0.02 to
0.04 pu below the value that the rule of the test assumes.

A second search changed the inputs of the cut instead: ``v_s`` from the
frame of this tick, from a DDSRF of the filter voltage or from this tick's
currents, the damping share unfiltered or rising at once, lags that grow
with the distance from the target, the reference in use reset to the rule
at the first cut, and integrators moved to the anchor. None passed a hold
without failing another case. After the link step the vector limit holds
the applied voltage within 0.01 pu of the anchor, which lies 0.007 pu inside
VLIM+ while the request of the PI lies 0.3 pu outside, so the PI has no
authority over the slow L/R mode of the filter (about 36 ms), and the
integrator moves by less than 0.005 pu in the 200 ticks of the hold. An
anchor taken from the target of the rule instead of the reference in use
brought the high grid to 0.257 pu and the two Z_g commits to 0.441 and
0.544 pu and broke nothing, but every hold still failed. The holds need
authority for the PI near an anchor on the circle, or a faster integral
path.

The anchor ``v_s + Z u`` lies j X_2 u above the steady-state converter
voltage of the reference, because v+dq is the capacitor voltage and ``x_dec``
counts L2 as well. An anchor without X_2 was run on a scratch copy of the
model and did not bring the hold closer (0.342 pu).

K_NEG and the DC link
---------------------

With the negative-sequence reference in phase with v-dq, both unbalanced
sags with a phase jump at SCR 6 and ``K_NEG`` 2.5 charged the link after
the sag. In the model the sag of phase a to 0.1 pu tripped on
voltage-channel saturation at 2,122 V, 159 ms after the onset, and the sag
of phases a and b to 0.3 and 0.7 pu reached 2,013 V. The active power came
from two places:

* During the sag the stage exported 0.19 pu of active power in the negative
  sequence (``|V-|`` 0.28 pu, ``|I-|`` 0.66 pu, averaged from 40 to 140 ms),
  and ``|I-|`` left only 0.08 pu of id+ under ``IMAX``. The link swung
  between 1,050 and 1,334 V with the DC-link integrator at its clamp.
* When the grid returned, the DSOGI still reported the V- of the sag, and
  the reference then followed the V- that the stage's own current set up on
  the grid impedance. ``|I-|`` rose to 1.8 pu, the positive vector was cut
  at the limit while the PLL was still 25 degrees off, and id+ fell to
  -1.8 pu. The import averaged 2.3 pu over the last 2.5 ms before the trip.

Changes to the allocation of ``IMAX`` and to the recovery ramp did not cure
it. Leaving the negative sequence out of the ramp changed nothing, because
the supervisor stays in SAG until the DSOGI reports the return. Reserving
0.3 or 0.5 pu of id+ ahead of the reactive parts passed at SCR 6 but left
both SCR 3 cases tripping. Capping ``|I-|`` at 0.3 pu passed every case
with the link up to 1,784 V, but gives up most of the injection.

The law now turns the reference by -90 degrees (``id- = K_NEG vn_q``,
``iq- = -K_NEG vn_d``, doc/outer.rst). The stage then absorbs
negative-sequence reactive power and lowers ``|V-|`` instead of carrying
active power in that sequence. For the sag of phase a to 0.1 pu at SCR 6,
``|V-|`` falls from 0.28 to 0.20 pu, ``|I-|`` is 0.50 pu, id+ keeps
0.45 pu and the link stays between 1,095 and 1,231 V. A turn of
+90 degrees raises ``|V-|`` to 0.46 pu. Every case with ``K_NEG`` 2.5 now
rides through (`Results`_).

The figures of this section come from the sag cases of
``dv/model/imb_model/ride_cases.py``, run outside make with the in-phase
reference, the variants named above and the turned reference. Only the
figures of `Results`_ are measured by ``make test-model_ride``.

Start, restart and commit cases
-------------------------------

Three top-level tests of the start and gain-change rows failed, and the
loop model repeats each of them with the sequence and the bounds of its test
(``night_start``, ``restart_voc`` and ``kff_commit_step`` in ``make
test-model_ride``). The commit test passes in its corrected form, the night
start passes on the model with the feasible references, and the restart
passes with the DC-link gains of `Reset values`_.

``top_kff_commit`` measured a settling transient, not the commit, in its
first form. That test stepped the active-current reference from 0 to 1 pu
together with 16 times ``ki_ts`` for 250 ticks and measured 40 ticks after
the gain was restored. The step rode the vector limit for about 200 ticks.
In the tick log the d request sat at ``out_max`` with 0.8 pu cut, xd+ wound
up to ``int_max`` because ``k_track`` was not raised with ``ki_ts``
(doc/cc.rst), and id+ overshot to 1.57 pu. The excess of the integrator
then decayed with the integral time of 64 ms, and the swing of the PLL
after the 12 degree turn of the capacitor voltage left an iq error of up to
0.09 pu for about 1,000 ticks. The errors were 0.336, 0.329 and 0.126 pu in
the three windows, and the loop model gave nearly the same errors without
any commit. The test now ramps the reference to 1 pu in ten steps of 20
ticks, settles the integrators and then waits 2,000 ticks for the PLL
(doc/testbench.rst). The model case ``kff_commit_step`` follows the same
sequence and gives 0.011, 0.010 and 0.005 pu, with and without the commits.
In the tick log the commit of ``k_ff`` 1.0 moves xd+ as specified and id+
does not step.

``top_restart_voc`` counts two currents that the control of this tick
cannot change. The trip at 0.55 pu of export leaves the filter capacitor
ringing with L2 and the grid inductance at about 490 Hz, damped only by the
series resistance (time constant about 60 ms). At the clear the tick log of
``make test-top_restart_voc`` shows 0.16 pu of grid current, and the model,
which has no diode conduction, 0.29 pu. With the gates left off the model
peak over the 20 ms window is 0.39 pu, and with the restart 0.37 pu, so the
preset start damps the ring and adds no inrush. The grid current then
follows the DC-link loop, which must export the 0.55 pu that brings the
link from the open-circuit voltage to its reference. The integrator of
imb_outer starts from zero after the trip, and near the open-circuit voltage
only the integrator moves the link, so its ramp sets the settling. With the
former reset gains (1.0 and 0.020) the current reached only 0.30 pu at the
end of the 20 ms window, and the link came within 2 % at tick 1,080 (model
1,098). The reset gains of `Reset values`_ were chosen for this case
(`DC-link gains`_). With them the current reaches the export inside the
window, 0.026 pu above the largest reference of the model (0.59 against
0.56 pu), and the link is within 2 % from tick 185 of the model. In
``make test-top_restart_voc`` the link is at 1,261 V at the clear, the peak
grid current stays 0.007 pu below the largest reference, and the link is
within 2 % from tick 143.

The settling bound of the restart is six time constants of the DC-link
crossover, as for the former bound of 990 ticks (Outer loop and
ride-through supervisor, Tuning). The plant from id+ to the link is
``G = S_base / (C V_ref V_base) = 1 MW / (5 mF x 1,127 V x 563.4 V) = 315``
per second, and with the integral gain per second ``KI = KI_TS_DC / 250 us``
the crossover solves

``w_c^2 = G^2 (KP_DC^2 + (KI / w_c)^2)``.

The gains 0.30 and 1.76e-3 give 97 rad/s and 988 ticks, the bound of 990,
and 1.0 and 0.020 gave 324 rad/s and 296 ticks. The reset 1.3 and 0.120
give 507 rad/s, so the bound is ``6 / w_c / 62.5 us = 189`` ticks.
``restart_voc`` computes it from the reset words (``link_settle_bound``).
With these gains the restart after a host trip at 0.55 pu of export draws
no inrush, and the link is within 2 % of its reference from tick 143 after
the clear in ``make test-top_restart_voc`` and from tick 185 in
``restart_voc`` of ``make test-model_ride``. The phase margin of the loop on
the bare capacitor falls from about 63 to about 34 degrees.

``top_start_bare`` asks for an operating point at the edge of the linear
range. At the link reference VLIM is 1.155 pu, while Q_REF -0.5 pu at SCR 6
needs a converter voltage of 1.147 pu, because the capacitor voltage rises
to 1.10 pu through the grid impedance. The damping and negative-sequence
shares take a further 0.02 to 0.04 pu, so the positive d request is cut in
every tick (in the tick log of ``make test-top_start_bare``, VLIM+ is 1.10
to 1.19 pu and ``DV_D`` is negative in 502 of 502 ticks from tick 1,400).
The active current can then rise only by the small d margin above the
voltage that the reactive current needs. It lags the DC-link reference by up
to 0.27 pu, the DC-link integrator of imb_outer winds up against the limit,
and the link swings between 1,084 V and 1,168 V. The model shows the same
swing (1,067 V to 1,211 V in the last 200 ticks of the window). A larger
``k_track`` removes the swing in the model from 2^-7 on (`Search`_), but it
breaks the overmodulation case and is not used. The feasible references remove the swing
on the model. The cut lowers the capacitive reference to what the link can
carry, the DC-link integrator holds against the cut, and the link is
within 2 % of its reference from tick 856 (``night_start`` in ``make
test-model_ride``).

Search
------

You can repeat the search below with::

   cd dv/model
   python3 -m imb_model.tuning --ride

The figures of this section were measured with that command, outside make,
with the angle-keeping law of the last row above and the reset values of
the other words. The search was not repeated with the law that is built. The search
first steps the current reference by 0.2 pu at SCR 6 on a stiff link of 2 x 1.2 pu with ``kp_n`` =
``kp``, ``ki_ts_n`` = ``ki_ts`` and ``k_track`` = ``ki_ts`` / ``kp``:

.. list-table::
   :header-rows: 1

   * - ``kp``
     - ``ki_ts``
     - Overshoot at ``k_ff`` 0.5, 0.75, 1.0
   * - 1.0
     - 0.001
     - 4.3 %, 5.8 %, 9.7 %
   * - 1.0
     - 0.0015
     - 5.5 %, 6.8 %, 9.7 %
   * - 1.0
     - 0.002
     - 7.1 %, 8.4 %, 9.8 %
   * - 1.0
     - 0.003
     - 10.4 %, 11.7 %, 13.0 %
   * - 1.25
     - 0.001
     - 5.2 %, 8.6 %, 12.1 %
   * - 1.25
     - 0.0015
     - 4.8 %, 8.3 %, 12.0 %
   * - 1.25
     - 0.002
     - 5.6 %, 8.2 %, 12.0 %

``kp`` 1.25 with ``ki_ts`` 0.0015 rises to 90 % in 19 ticks against 25, but
in the imb_cc unit test
(``make test-cc``, run 9) it leaves the current 3.5 % above its reference 400
ticks after a release from the vector limit, where the test allows 2 %, and
in the model it rides through no more cases than the reset values.

It then runs three DC-link cases over ``KP_DC`` and ``KI_TS_DC``:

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
     - 880 (peak 1,505 V)
     - 1,120 V
   * - 0.30
     - 0.03
     - 398
     - 855 (peak 1,540 V)
     - 1,127 V
   * - 0.60
     - 0.02
     - 575
     - 531 (peak 1,338 V)
     - 1,127 V
   * - 1.0
     - 0.01
     - 1,092
     - 311 (peak 1,315 V)
     - 1,126 V
   * - 1.0
     - 0.02
     - 563
     - 427 (peak 1,306 V)
     - 1,127 V
   * - 1.5
     - 0.02
     - 545
     - 197 (peak 1,303 V)
     - 1,127 V

Every pair with ``KI_TS_DC`` of 0.02 or more and ``KP_DC`` of 0.6 or more
passes all three. ``KP_DC`` 1.0 keeps the link peak after the bare-capacitor
sag near 1,300 V, which smaller gains raise to 1,340 to 1,540 V, and
``KI_TS_DC`` 0.02 brings the IMAX release within 2 % in 563 ticks against the
bound of 990. These figures were taken before the night start got the
settling bound of its top-level test. Of the pairs of the table only
``KP_DC`` 0.30 with ``KI_TS_DC`` 0.00176 meets that bound (within 2 % from
tick 801), and it misses the IMAX release.

The search of `DC-link gains`_ below, which adds the restart, replaces this
one.

DC-link gains
~~~~~~~~~~~~~

The restart at the PV open-circuit voltage (`Start, restart and commit
cases`_) sets the DC-link gains, because only the integrator moves the link
there and the bound of the case follows the crossover of the gains. The
search runs every case of ``make test-model_ride`` over ``KP_DC`` and
``KI_TS_DC`` with the other reset values and with an eighth of the integral
gain in SAG and RECOVERY (Outer loop and ride-through supervisor, Tuning)::

   python3 -m imb_model.tuning --link

Ten required cases fail with every pair of the table (``cut_start``,
``cut_jump20``, ``cut_hold_top``, ``cut_highgrid_top``, the two holds with
Z_g 0, the two Z_g commits, ``export_unbal_outer`` and ``windup``), and the
last column gives the others. No pair misses a reported case.

.. list-table::
   :header-rows: 1

   * - ``KP_DC``
     - ``KI_TS_DC``
     - Restart, within 2 % from tick (bound)
     - Bare-capacitor sag, within 2 % from tick (peak)
     - Night start, within 2 % from tick
     - Required cases passed of 37
     - Other failing cases
   * - 1.0
     - 0.020
     - 1,098 (296)
     - 876 (1,357 V)
     - 856
     - 26
     - ``restart_voc``
   * - 1.0
     - 0.100
     - 239 (223)
     - 456 (1,359 V)
     - 1,070
     - 25
     - ``night_start``, ``restart_voc``
   * - 1.0
     - 0.120
     - 187 (210)
     - 526 (1,360 V)
     - 1,046
     - 26
     - ``night_start``
   * - 1.2
     - 0.120
     - 186 (196)
     - 471 (1,367 V)
     - 893
     - 27
     - none
   * - 1.3
     - 0.100
     - 239 (198)
     - 227 (1,368 V)
     - 456
     - 26
     - ``restart_voc``
   * - 1.3
     - 0.120
     - 185 (189)
     - 458 (1,370 V)
     - 516
     - 27
     - none
   * - 1.4
     - 0.120
     - 184 (182)
     - 444 (1,371 V)
     - 685
     - 26
     - ``restart_voc``
   * - 1.5
     - 0.120
     - 183 (175)
     - 209 (1,373 V)
     - 871
     - 26
     - ``restart_voc``
   * - 2.0
     - 0.120
     - 178 (143)
     - 200 (1,377 V)
     - 1,027
     - 25
     - ``night_start``, ``restart_voc``

The restart runs in NORMAL, so its figures do not depend on the gain in
SAG. With ``KI_TS_DC`` 0.110 it settles from tick 215 or 216 with every
``KP_DC`` from 1.1 to 1.4, which misses the bound of each (186 to 209
ticks). With 0.120, ``KP_DC`` 1.2 and 1.3 pass every case that any pair
passes, and 1.3 is kept because the night start settles from tick 516
instead of 893 (bound 990). 1.0 misses the bound of the night start, and 1.4
and above the bound of the restart. The word range of ``KI_TS_DC`` ends at
0.125.

The same search with the full integral gain in every state loses more. With
1.3 and 0.120 the bare-capacitor sag then falls to 619 V and the unbalanced
sag to 0.3, 0.7 and 1.0 pu at SCR 3 with ``K_NEG`` 2.5, a reported case,
stays out of NORMAL, and ``KP_DC`` 1.2 and below miss the tracking bound of
``overmod_sag`` (0.053 pu at 1.2, bound 0.05).

The tracking gain is scanned with::

   python3 -m imb_model.tuning --track

which runs the night start, the ``k_ff`` commit case of ``top_kff_commit``
and the overmodulation case with the other reset values. The commit errors
are 0.011, 0.010 and 0.005 pu for every value, so they are left out of the
table:

.. list-table::
   :header-rows: 1

   * - ``k_track``
     - Night start, within 2 % from tick
     - Overmodulation, tracking error (pu)
   * - 2^-10 (reset)
     - never
     - 0.010
   * - 2^-9
     - never
     - 0.187
   * - 2^-8
     - never
     - 0.423
   * - 2^-7
     - 810
     - 0.609
   * - 2^-6
     - 307
     - 0.711
   * - 2^-5
     - 327
     - 0.765
   * - 2^-4
     - 335
     - 0.791

The overmodulation case allows 0.1 pu, so ``k_track`` keeps its reset value.

The words of the feasible references are scanned with::

   python3 -m imb_model.tuning --cut

which runs ten cases (the night start, both night runs, the export hold,
the single-phase sag, the start at zero reference, the high grid,
``cut_hold_top``, ``cut_recover`` and the windup case) with one word moved
from its reset value at a time. The hold miss is the worst distance of the
current from the rule in ``cut_hold_top`` from tick 80.

.. list-table::
   :header-rows: 1

   * - Word moved
     - Cases passed (of 10)
     - Night run, highest link
     - Hold miss
     - Start peak
   * - none (reset values)
     - 7
     - 1,178 V
     - 0.334 pu
     - 0.147 pu
   * - ``k_cut_lag`` 2^-4
     - 7
     - 1,170 V
     - 0.334 pu
     - 0.143 pu
   * - ``k_cut_lag`` 2^-5
     - 7
     - 1,174 V
     - 0.329 pu
     - 0.146 pu
   * - ``k_cut_lag`` 2^-7
     - 5
     - 1,200 V
     - 0.352 pu
     - 0.149 pu
   * - ``k_damp_lpf`` 2^-4
     - 7
     - 1,181 V
     - 0.335 pu
     - 0.159 pu
   * - ``k_damp_lpf`` 2^-6
     - 8
     - 1,181 V
     - 0.334 pu
     - 0.140 pu
   * - ``k_damp_lpf`` 2^-8
     - 6
     - 1,191 V
     - 0.338 pu
     - 0.115 pu
   * - ``k_vn_lpf`` 2^-6
     - 7
     - 1,176 V
     - 0.329 pu
     - 0.159 pu
   * - ``k_vn_lpf`` 2^-10
     - 6
     - 1,179 V
     - 0.336 pu
     - 0.144 pu
   * - ``v_margin`` 0.007 pu
     - 7
     - 1,180 V
     - 0.365 pu
     - 0.093 pu
   * - ``v_margin`` 0.028 pu
     - 6
     - 1,178 V
     - 0.286 pu
     - 0.282 pu
   * - ``i_floor`` 0
     - 5
     - 1,184 V
     - 0.334 pu
     - 0.147 pu
   * - ``i_floor`` 0.02 pu
     - 7
     - 1,177 V
     - 0.334 pu
     - 0.147 pu

The night run allows 1,183 V and the start 0.140 pu. Every point fails the
hold and the windup case. ``k_cut_lag`` 2^-7 fails the night start and the
night run. A slower ``k_damp_lpf`` lowers the start peak, and 2^-6 passes
the start, but in the whole test it lets ``cut_highgrid_top`` trip on
current saturation, and 2^-8 fails the night run and ``cut_hold``. A faster
one raises the start peak and, at 2^-4, the inrush of the restart
(about 0.2 pu, bound 0.1). ``k_vn_lpf`` 2^-10 fails ``cut_recover``. A smaller
``v_margin`` passes the start and fails ``cut_hold``. Without ``i_floor``
both night runs fail.

The scan took about 2 minutes on two cores.

Results
-------

Measured by ``make test-model_ride`` with the reset values above, the law
of `Control law`_, the feasible references of `Feasible references`_ and the
negative-sequence reference of `K_NEG and the DC link`_. The test reads
the whole reset bank, the feasible-reference words included, from the
register package. Peak is the
largest ``|I+| + |I-|`` over two grid cycles from two cycles after the
onset. A case at SCR 3 and a balanced case at 0.2 pu are reported and not
required. The expected current of an infeasible reference is the current
of the rule, worked out from the plant's values with a tolerance of
0.05 pu.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Figures
   * - Current step 0.2 pu, SCR 6
     - pass
     - overshoot 4.3 %, 90 % after 25 ticks, no limit
   * - Balanced sags 0.8 and 0.5 pu at SCR 3, 6, 12
     - pass
     - peak 0.67 to 1.04 pu, lowest link 1,051 V
   * - Balanced sags 0.2 pu at SCR 3, 6, 12
     - pass (reported)
     - peak 0.96 to 1.03 pu, link up to 1,550 V
   * - a 0.3, b 0.7 pu, 30 degrees, SCR 6, K_NEG 0
     - pass
     - peak 0.84 pu, ``|I-|`` 0.038 pu at 40 ms, 0.016 pu at 100 ms
   * - a 0.1 pu, 25 degrees, SCR 6, K_NEG 0
     - pass
     - peak 0.82 pu, ``|I-|`` 0.056 pu at 40 ms, 0.013 pu at 100 ms
   * - a 0.3, b 0.7 pu, 30 degrees, SCR 6, K_NEG 2.5
     - pass
     - peak 1.03 pu, link 1,054 to 1,199 V
   * - a 0.1 pu, 25 degrees, SCR 6, K_NEG 2.5
     - pass
     - peak 1.02 pu, link 1,106 to 1,219 V
   * - Unbalanced sags at SCR 3, K_NEG 0
     - pass (reported)
     - peak 0.81 and 0.78 pu, ``|I-|`` at most 0.045 pu at 40 ms
   * - Unbalanced sags at SCR 3, K_NEG 2.5
     - pass (reported)
     - peak 0.98 pu, link 1,015 to 1,201 V
   * - Export of 1 pu held 100 ticks after the link falls from 2 x 540 V to
       2 x 500 V (``cut_hold``)
     - pass
     - rule current 0.998 + j0.012 pu, worst miss from tick 10 is 0.011 pu,
       the last 50 ticks within 0.0022 pu of each other, no limit
   * - Phase a to 0.1 pu from 1 pu export, SCR 6 (``cut_sag1ph``)
     - pass
     - first cut at tick 2,428, after the return (bound: none in the first
       20 ms), peak 1.038 pu, no backstop
   * - Night run at full capacitive droop, 1 s (``cut_night``)
     - pass
     - droop asks for 0.96 pu, 0.44 pu delivered, link 1,118 to 1,175 V
       (bound 1,071 to 1,183 V)
   * - The same on a 1,400 V link (``cut_night_floor``)
     - pass
     - link 1,365 to 1,455 V (bound 1,330 to 1,470 V), no cut
   * - Grid at 1.1 pu, 1 pu export, link lowered into the cut
       (``cut_highgrid``)
     - pass
     - cut from 1,097 V, export 0.992 pu against 0.997 pu of the rule,
       current 0.007 pu from the rule
   * - Start at zero reference on a 975.8 V link (``cut_start``)
     - fail
     - rule current 0.040 pu absorbing, peak grid current 0.147 pu (bound
       0.140 pu), from the damping share of the enable
   * - Sag to 0.5 pu, return with a 20 degree jump (``cut_jump20``)
     - fail
     - radial backstop in 20 ticks (bound 0), no cut while the PLL settles,
       no trip
   * - Capacitive host reference of 1 pu on a link of VLIM 1.10 pu, phase a
       to 0.3 pu for 150 ms (``nseq_recover``, as ``top_nseq_recover``)
     - pass
     - rule current -0.024 - j0.251 pu, within 0.022 pu of it before the sag
       and 0.019 pu at the end, ``|I-|`` 0.040 and 0.014 pu at 40 and 100 ms
       after the sag, vector limit in 552 ticks after the return
   * - VDC_REF to 1.7 pu and back with the PV removed and a 10 ohm load
       (``overmod_sag``, as ``top_overmod_sag``)
     - pass
     - link down to 733 V, cut and limit clear 301 ticks after the release
       (bound 990), tracking within 0.034 pu from 40 ticks later, link
       1,123 V at the end
   * - id 0.8 and iq -0.5 pu held 200 ticks after the link steps from
       2 x 650 V to 2 x 540 V, Z_g of the grid (``cut_hold_top``)
     - fail
     - 0.334 pu from the rule from tick 80 (bound 0.05), means 0.307 pu
       apart (bound 0.02), vector limit in every tick, VLIM' above VLIM+ by
       more than the one-tick rise in 9 ticks (`Link steps into the cut`_)
   * - Grid at 1.1 pu, link ramped to VLIM 1.10 pu, Z_g of the grid
       (``cut_highgrid_top``)
     - fail
     - 0.434 pu from the rule from tick 80, export within 0.082 pu of it,
       means 0.248 pu apart, vector limit in every tick, no trip
   * - The hold of ``cut_hold_top`` with Z_g 0 at SCR 3, run for four grid
       cycles (two to the start of the peak meter and two of the meter)
       (``cut_hold_zg0_scr3``)
     - fail
     - 0.456 pu from the fixed point of the rule from tick 80 (bound 0.1),
       the last 50 ticks within 0.015 pu (bound 0.02), peak 0.80 pu, no trip
   * - The same at SCR 12 (``cut_hold_zg0_scr12``)
     - fail
     - 0.197 pu from the fixed point from tick 80, the last 50 ticks within
       0.003 pu, peak 0.83 pu
   * - Z_g of the grid committed alone 200 ticks into a hold of 400 ticks
       at SCR 6, Z_g 0 before (``cut_zg_commit``)
     - fail
     - 0.577 pu from the new rule from 80 ticks after the commit (bound
       0.05), no trip, no backstop
   * - Z_g of twice the grid's committed alone at SCR 6 (``cut_zg_double``)
     - fail
     - 0.716 pu from the new rule from 80 ticks after the commit, no trip
   * - Phase a to 0.2 pu for 150 ms at SCR 6 and back, supervisor's
       capacitive recovery reference (``cut_recover``)
     - pass
     - no cut in the 129 capacitive ticks after the return
   * - Export of 0.8 pu on host references through a sag of phase a to
       0.5 pu for 150 ms, PV link of 1,000 V open-circuit voltage, measured
       over the last four grid cycles of the sag (``cut_export_unbal``)
     - pass
     - cut in every tick, 100 Hz part of the reference in use 0.011 pu in q
       and 0.002 pu in d (bound 0.02), link ripple 11.4 V at 100 Hz
   * - Export of 0.8 pu under the DC-link loop through a sag of phase a to
       0.5 pu for 150 ms, link reference lowered to 1.85 pu, measured over
       ten periods of 100 Hz from 40 ms as in ``top_export_unbal``
       (``export_unbal_outer``)
     - fail
     - 100 Hz part of the reference in use 0.027 pu (bound 0.02), 0.024 pu
       in the references of imb_outer, cut in 47 % of the ticks (bound
       90 %), link 1,076 V with a 100 Hz ripple of 4.0 %
   * - IMAX 0.3 to 1.0 pu near the PV open-circuit voltage
     - pass
     - link 1,186 V at the release, within 2 % after 97 ticks (bound 990)
   * - 0.5 pu sag on the bare capacitor
     - pass
     - link 1,014 to 1,370 V, within 2 % after 458 ticks
   * - Vector limit and recovery (``windup``)
     - fail
     - rule current -0.017 - j0.270 pu on 2 x 540 V. First hold: cut in every
       tick, 0.087 pu from the rule. Released by 1,360 V: within 20 % of the
       step after 119 ticks (bound 40), the return following ``k_cut_lag``.
       Second hold: 0.822 pu from the rule, id drifting to 0.70 pu, and the
       zero reference is not reached in 120 ticks
   * - Gate enable on a live grid
     - pass
     - peak grid current 0.051 pu in 20 ms
   * - Night start, bare capacitor, Q_REF -0.5 pu
     - pass
     - within 2 % from tick 516 (bound 990), link up to 1,337 V
   * - Restart with the link at the PV open-circuit voltage
     - pass
     - peak grid current 0.026 pu above the largest reference in 20 ms
       (bound 0.1 pu), link within 2 % from tick 185 (bound 189,
       `Start, restart and commit cases`_)
   * - ``k_ff`` 0.5 to 1.0 and back at 1 pu export
     - pass
     - worst current error 0.005 pu
   * - ``k_ff`` commit at 1 pu export, as in ``top_kff_commit``
     - pass
     - errors 0.011, 0.010 and 0.005 pu (bound 0.05 pu), the same without
       the commits
   * - Droop, grid at 1.05 and 0.95 pu
     - pass
     - iq 0.079 and -0.063 pu, within 0.2 % of the droop
   * - Overmodulation, VDC_REF lowered to 1.7 pu with a 10 ohm load
     - pass
     - cut or limit in 1,585 ticks, vector limit in none, peak 0.24 pu,
       tracking within 0.041 pu after the cut

Ten required cases fail, so the test is on the known-issues list. Every
case that passed with the d priority and the static damping allowance of
the earlier law still passes, and ``cut_hold``, ``nseq_recover`` and, with
the DC-link gains of `Reset values`_ (`DC-link gains`_), ``restart_voc``
pass in addition. The table below gives the part of each change in the verdicts,
measured by adding it alone to the earlier law and by removing it alone
from the law with the damping share taken at once, the unfiltered negative
share of imb_mod and a link hold rising 2^-12 pu per tick.

.. list-table::
   :header-rows: 1

   * - Change
     - Effect
   * - Limit towards the anchor
     - Moves the link-step holds from 1.0 to 2.4 pu to 0.24 to 0.46 pu from
       the rule, and is needed by ``cut_night`` and ``nseq_recover``
   * - Cut on the source voltage and the admittance from the four words
     - Act only where Z_g is programmed; without the formed admittance a
       commit of Z_g alone leaves the current 2.0 to 3.4 pu from the rule
   * - Link hold rising 2^-12 pu per tick
     - Fails ``cut_recover`` (about 120 absorbing ticks) and
       ``cut_export_unbal`` (0.04 to 0.07 pu at 100 Hz)
   * - Damping share taken at once
     - Fails ``cut_sag1ph`` (cut from tick 3), ``cut_night_floor`` (1,480 V)
       and the restart inrush (0.75 pu)
   * - Static damping allowance of 0.02 pu
     - Costs 0.14 pu of current against the rule and fails ``cut_hold`` and
       ``nseq_recover``
   * - One lag gain instead of a 4 times deeper cut and a 2 times faster return
     - Needed by ``cut_night`` with the limit towards the anchor
   * - Clamp skip of the DC-link integrator
     - Changes no figure of this test

The remaining misses have these causes.

* At a link step the current must leave its operating point at once, and
  the limit towards the anchor leaves only the margin between VLIM' and
  VLIM+ to bring it back outwards, so it orbits along VLIM+ for about 350
  ticks (``cut_hold_top``, ``cut_highgrid_top``, the Z_g cases and the second
  hold of ``windup``). The filtered damping share lets the anchor leave VLIM+
  in the transient, which raises ``cut_highgrid_top`` and the Z_g commits
  against a damping share taken at once (0.148, 0.416 and 0.607 pu).
* The LC ring of the gate enable still reaches VLIM' through ``k_damp_lpf``
  and cuts the zero reference of ``cut_start`` towards absorbing current.
  2^-6 passes it (0.1396 pu) but lets ``cut_highgrid_top`` trip on current
  saturation.
* The return from a cut follows ``k_cut_lag`` (2^-6 per tick), which takes
  the windup release 119 ticks to come within 20 % of its step (bound 40).
* ``cut_jump20``: the negative-sequence and damping shares of the jump exceed
  VLIM, and v+q of the jump stays inside VLIM', so there is no cut.
* ``export_unbal_outer``: the DC-link integrator takes every step that the
  cut leaves it, so the reference of imb_outer settles at the edge of the
  cut, where the current limit (``IMAX`` less the measured ``|I-|`` of
  about 0.04 pu) lies only about 0.01 pu above the current that the export
  needs. VLIM' still moves with the 100 Hz ripple of the link inside its
  band (about 0.03 pu), so the cut flag toggles at 100 Hz, and the cut
  carries most of the 100 Hz part of the reference in use. On host
  references above the current of the cut (``cut_export_unbal``) the cut
  acts in every tick.

The test takes about 15 s on two cores.

Note that the model figures are a design aid and were not measured on the
chip. The top-level tests measure the chip.

Simplified current loop
-----------------------

``make test-model_tuning`` checks the positive-sequence loop of
``dv/model/imb_model/loop.py`` (ideal PLL, feedforward of the voltage at the
point of connection) with the reset values of imb_cc. It gives an overshoot
of 2.9 % at SCR 6, and the resonant poles stay within a radius of 0.86 from
SCR 2 to a stiff grid. ``make test-model_loop`` closes the same plant around
the bit-exact model of imb_sync, imb_cc and imb_mod with its own copy of the
banks. It fails (known issue), because the 0.2 pu step reaches the vector
limit in 2 ticks, so it does not measure the linear loop.
