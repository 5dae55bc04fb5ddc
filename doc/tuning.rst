Tuning
======

The reset values of the imb_cc, imb_sync, imb_outer and imb_mod banks are
checked on a floating-point model of the whole control law at tick rate
(``dv/model/imb_model/ride.py``), closed around the plant of the testbench.
The model runs every case that the ride-through, limit and start-up
requirements name, and ``make test-model_ride`` runs them with the reset
values that it reads from the register package (``rtl/pkg/imb_reg_*.svh``).

The values below hold for the law of `Control law`_, which the design
builds. With the plain d priority of the first form of the change, 2 of the
26 cases pass in the model with any gains that were tried (`What the model
shows`_).

Reset values
------------

Only the DC-link gains of imb_outer change. The current-loop gains keep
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
     - 1.0 pu current per pu (1.57 A/V on the DC side)
     - 0x04000
     - imb_outer, Q3.14 (was 0.30)
   * - ``KI_TS_DC``
     - 0.020 per outer tick
     - 0x051EC
     - imb_outer, Q0.20 (was 1.76e-3)

``kp_n``, ``ki_ts_n``, ``k_track``, the DDSRF filter words, ``int_max``,
``out_max`` and the PLL gains of imb_sync (15 Hz, critically damped) keep
their reset values. A 25 Hz PLL, the fastest that the format of ``ki``
allows, was tried and rode through fewer cases.

Two words are new. ``c_f`` of the imb_cc bank is the filter capacitance,
0.05 pu, and ``RESERVE`` of the imb_mod bank is the import reserve, 0.30 pu
of q voltage.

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

The law keeps the structure of the architecture: the damping term and the
negative sequence are taken from VLIM first, the positive vector is limited
within the rest (VLIM+), a q request that charges the link keeps up to the
import reserve, a radial backstop limits the total, imb_cc back-calculates
its positive-frame integrators against the per-axis differences, every
integrator is preset to (1 - ``k_ff``) v-dq while the gates are off, and a
``k_ff`` change moves the integrators by (old - new) ``k_ff`` v-dq. The model
showed that three parts of it must differ from the first form of the change:

#. d priority only up to the grid voltage (imb_mod). With q_keep the
   reserved import q, the limit of a request outside VLIM+ is

   ``floor = min(max(d, 0), max(v+d, 0), sqrt(VLIM+^2 - q_keep^2))``,
   ``q' = sign(q) min(|q|, sqrt(VLIM+^2 - floor^2))``,
   ``d' = clamp(d, sqrt(VLIM+^2 - q'^2))``,

   where v+d is the positive d voltage of imb_sync. d keeps its priority up
   to the grid voltage, then q is served, then the rest of d.
#. Negative-sequence share without the proportional term (imb_mod). The
   magnitude taken from VLIM is that of v- without ``kp_n`` times its error
   (``vbase_nd``, ``vbase_nq`` of imb_cc).
#. Damping without the fundamental (imb_cc). The damping term is

   ``damp = k_d (ig - ic + j omega(k-1) C_F (v+ab - v-ab))``

   in alpha-beta, with the DSOGI sequences of imb_sync of the same tick.
   The added term is the capacitor current at the fundamental, so only the
   resonance remains.

An angle-keeping radial limit with back-calculation of all four integrators
against its scale, together with the preset, the ``k_ff`` move and the
damping of item 3, passes three more cases in the model (25 of 26, the
windup case failing). It is not built, because it lowers the d voltage
below the grid voltage at the limit, which the architecture rules out. The
difference is listed among the known issues.

What the model shows
--------------------

The cases were run with four laws, the reset values above and the
three-wire plant: the law before the change (angle-keeping limit,
integrators at zero while stopped), the plain d priority of the first form
of the change, the law of `Control law`_, and the angle-keeping limit with
the preset, the ``k_ff`` move and the damping without its fundamental.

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
   * - `Control law`_ (built), negative sequence in phase with v-dq
     - 22
     - vector limit and recovery, phase a at 0.1 pu with K_NEG 2.5 at SCR 6,
       both unbalanced sags with K_NEG 2.5 at SCR 3 (reported)
   * - `Control law`_ (built), negative sequence turned by -90 degrees
       (`K_NEG and the DC link`_)
     - 25
     - vector limit and recovery
   * - Angle-keeping limit with the preset and the damping of item 3
     - 25
     - vector limit and recovery

The counts above were taken with the first 26 cases, before the night start
got the settling bound of its top-level test and before the restart and the
commit after a step were added.

The failures of the top-level tests compare with the model as follows.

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
       0.25 pu. With the new values the link is within 2 % after 563 ticks
       in the model and after 570 ticks in ``make test-top_outer_windup``,
       which now passes.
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
       positive-sequence transient. These three effects are the reasons for
       the three items of `Control law`_.
   * - Half feedforward and a 65 ms integrator
     - A grid-voltage change that the feedforward does not carry is left to
       the integrator. The 5 % step overshoot allows ``ki_ts`` of about
       0.001 at ``k_ff`` 0.5, and ``k_ff`` 1.0 gives 10 to 13 % because the
       feedforward of the filtered capacitor voltage returns the drop of
       the current on L2 and the grid with the DSOGI lag. With the law that
       is built the sags ride through and ``|I-|`` meets the bounds of doc/cc.rst
       with the integrator as it is.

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
test-model_ride``). None of the causes lies in imb_cc or imb_mod, so the law
and the reset values of both units stay as they are. The commit test now
passes in its corrected form, and the other two still fail.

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
imb_outer starts from zero after the trip, and the current reaches 0.30 pu
at the end of the window (model 0.31 pu), which is the figure of the test.
The same integrator ramp sets the settling of the link (tick 1,080, model
1,096), because near the open-circuit voltage only the integrator moves the
link. A faster DC-link integrator settles sooner but draws more current in
the first 20 ms.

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
breaks the overmodulation case and is not used. The swing can only be
removed outside imb_cc and imb_mod, by a DC-link integrator that does not
integrate towards more export while imb_mod cuts the positive d, or by a
reactive reference that the link can carry.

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

Results
-------

Measured by ``make test-model_ride`` with the reset values above, the law
of `Control law`_ and the negative-sequence reference of `K_NEG and the DC
link`_. Peak is the largest ``|I+| + |I-|`` over two grid cycles
from two cycles after the onset. A case at SCR 3, and a balanced case at
0.2 pu, is reported and not required.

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
     - peak 0.67 to 1.07 pu, lowest link 1,007 V
   * - Balanced sags 0.2 pu at SCR 3, 6, 12
     - pass (reported)
     - peak 0.96 to 1.03 pu, link up to 1,665 V
   * - a 0.3, b 0.7 pu, 30 degrees, SCR 6, K_NEG 0
     - pass
     - peak 0.83 pu, ``|I-|`` 0.035 pu at 40 ms, 0.014 pu at 100 ms
   * - a 0.1 pu, 25 degrees, SCR 6, K_NEG 0
     - pass
     - peak 0.81 pu, ``|I-|`` 0.055 pu at 40 ms, 0.021 pu at 100 ms
   * - a 0.3, b 0.7 pu, 30 degrees, SCR 6, K_NEG 2.5
     - pass
     - peak 1.03 pu, link 1,088 to 1,211 V
   * - a 0.1 pu, 25 degrees, SCR 6, K_NEG 2.5
     - pass
     - peak 1.04 pu, link 1,095 to 1,231 V
   * - Unbalanced sags at SCR 3, K_NEG 0
     - pass (reported)
     - peak 0.80 and 0.79 pu, ``|I-|`` at most 0.053 pu at 40 ms
   * - Unbalanced sags at SCR 3, K_NEG 2.5
     - pass (reported)
     - peak 0.99 pu, link up to 1,210 V
   * - IMAX 0.3 to 1.0 pu near the PV open-circuit voltage
     - pass
     - link 1,186 V at the release, within 2 % after 563 ticks (bound 990)
   * - 0.5 pu sag on the bare capacitor
     - pass
     - link 991 to 1,350 V, within 2 % after 555 ticks
   * - Vector limit and recovery
     - fail
     - id drifts by 0.69 and 0.87 pu along the limit. Released by a link
       of 1,360 V, the current is within 20 % of the step after 108 ticks
       (bound 40) and the limit clears. Released by a zero reference, it is
       not within 20 % after 120 ticks and the limit stays applied
   * - Gate enable on a live grid
     - pass
     - peak grid current 0.051 pu in 20 ms
   * - Night start, bare capacitor, Q_REF -0.5 pu
     - fail
     - never within 2 % from tick 990 (bound 990), link 1,067 V to 1,211 V in
       the last 200 ticks of the window, 1,134 V after 3,200 ticks, never
       below its start of 976 V
   * - Restart with the link at the PV open-circuit voltage
     - fail
     - peak grid current 0.37 pu in 20 ms (0.39 pu with the gates left off)
       against a largest reference of 0.29 pu, so 0.08 pu above it (bound
       0.1 pu), 0.31 pu at 20 ms, link within 2 % from tick 1,096 (bound 990)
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
     - limit in 1,691 ticks, peak 0.24 pu, tracking within 0.010 pu after
       the limit

The test takes about 20 s on two cores. Three required cases fail (the
windup, night start and restart cases), so the test is on the known-issues
list.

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
banks and measures 3.72 %.
