Outer loop and ride-through supervisor
======================================

imb_outer sets the four current references of imb_cc once every fourth
control tick. A PI controller on the DC-link voltage Vp + Vn gives the active
reference id+, with an eighth of its integral gain during a sag and its
recovery. The reactive reference iq+ comes from a set-point or a voltage
droop in normal operation, and from a piecewise-linear curve of ``|V+|`` during
a grid sag, when the negative-sequence current is ``K_NEG`` times ``|V-|``
and reactive to V-.
A current limit bounds ``|I+| + |I-|`` by ``IMAX`` and gives reactive current
priority, except for an import floor that it keeps for the DC-link loop. In
SAG and RECOVERY the limit counts the negative-sequence current that imb_cc
measures where it exceeds the reference. A
supervisor with the states NORMAL, SAG, RECOVERY and TRIP selects the
references and trips the stage when the grid voltage stays below a
voltage-time envelope for too long.

imb_cc makes the positive-sequence references feasible before its PI and
reports the cut of each axis in the same tick (doc/cc.rst). imb_outer reads
the cut of its own tick, which imb_cc made for the references of the last
outer tick. The DC-link integrator and the recovery ramp do not step further
in the direction in which their reference was cut, and the active current
that the limit leaves is taken from the reactive current that imb_cc
delivers after its cut. In an outer tick in which iq+, ``|I-|`` or ``IMAX``
steps by more than ``REF_STEP``, that cut says nothing about the new
references, so the integrator is not clamped in that tick. Every set of
references carries the count of the outer tick that wrote it, and imb_cc
returns the count with its cut.

All arithmetic runs on the unit's own engine (doc/engine.rst) through a fixed
table of 303 steps. Beside the engine sit the supervisor, a shift-subtract
helper that divides and takes square roots in a fixed number of clocks, and
the two copies of the references. The references are not on the latency
path, because imb_cc uses them from the next apex on.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset.
   * - ``i_start``
     - in
     - logic
     - Frame strobe F. Latches ``i_run`` and ``i_outer_phase``.
   * - ``i_apex``
     - in
     - logic
     - Carrier apex, one clock. Moves the next copy of the references to the
       current copy.
   * - ``i_outer_phase``
     - in
     - logic [1:0]
     - Tick count mod 4 from imb_seq. A tick whose phase is 1 at F is an
       outer tick.
   * - ``i_run``
     - in
     - logic
     - Gates enabled and not tripped. Sampled at F.
   * - ``i_tripped``
     - in
     - logic
     - Fault latch of imb_prot. Latched at F.
   * - ``i_cfg``
     - in
     - ``outer_cfg_t``
     - Configuration region (doc/regs_outer.rst). Latched at F.
       ``host_ref`` is for imb_cc and is not read here.
   * - ``i_coef``
     - in
     - ``outer_coef_t``
     - Active bank. ``IMAX`` is also the upper bound of limit pair 3.
   * - ``i_sync_exp``
     - in
     - ``sync_exp_t``
     - Reads ``vp_mag``, ``vn_mag``, ``vn_d`` and ``vn_q`` of the same tick.
   * - ``i_cc_exp``
     - in
     - ``cc_exp_t``
     - Reads ``cut_d``, ``cut_q``, ``cut_d_act``, ``cut_q_act``,
       ``id_n_filt`` and ``iq_n_filt`` of the same tick. ``cut_tick`` is read
       by an assertion only.
   * - ``i_dc_exp``
     - in
     - ``dc_exp_t``
     - Reads ``vp`` and ``vn`` of the same tick.
   * - ``i_cc_done``
     - in
     - logic
     - Not read. The engine starts at F like the other engines.
   * - ``o_exp``
     - out
     - ``outer_exp_t``
     - Current copy of the references and their ``ref_tick``, read by imb_cc.
   * - ``o_stat``
     - out
     - ``outer_stat_t``
     - Supervisor state and outer ticks spent in it (``OUTER_STATE``).
   * - ``o_sup_trip_evt``
     - out
     - logic
     - One clock when the supervisor enters TRIP. imb_prot latches it.
   * - ``o_sup_change_evt``
     - out
     - logic
     - One clock on every change of the supervisor state.
   * - ``o_done``
     - out
     - logic
     - One clock after the last write-back of an outer tick.

Timing
------

At F the unit latches ``run_r`` from ``i_run``, the trip state from
``i_tripped`` and the configuration words from ``i_cfg``, and the whole tick
uses these copies. A host clear or a configuration write that lands after F
therefore takes effect at the next F, and the values that the tick log
records at F are the ones the unit uses. When ``i_outer_phase`` is 1
at F, the tick is an outer tick and the engine starts with the other engines.
This happens in every fourth tick. The phase is the apex count of imb_seq,
and in the chip the first frame comes with the second apex after reset
(doc/sdm.rst). The first tick after reset therefore has phase 2, and the
fourth tick is the first outer tick. Step k reads its operands in clock
F+1+k and writes back in clock F+3+k, so step numbers compare directly with
those of imb_sync, imb_cc and imb_mod. Steps 140 to 142 work on registers
that the last outer tick left (the step test of ``IMAX`` and the copy of the
last ``|I-|``). The other steps up to 149 are bubbles, because everything
else the unit needs comes from the other units later in the tick.
``o_done`` is high in clock F+306. In the other ticks the engine does not
run and nothing in the unit changes.

.. list-table::
   :header-rows: 1

   * - Clock
     - Event
   * - F+176 (read clock of step 175), called S
     - The supervisor evaluates and its state changes at the end of the
       clock. ``o_sup_change_evt`` and ``o_sup_trip_evt`` are high in S+1.
   * - F+177 (read clock of step 176)
     - Helper starts the ramp weight w, valid from F+194.
   * - F+205 (read clock of step 204)
     - Helper starts the scale k from r10 and r9, valid from F+222.
   * - F+226 (read clock of step 225)
     - Helper starts the root of the measured ``|I-|`` from r13, valid from
       F+253.
   * - F+232 (write-back of step 229)
     - Flags f3 to f5 hold the three step tests, which decide the clamp of
       the integrator at step 299.
   * - F+273 (read clock of step 272)
     - Helper starts the square root of r13, valid from F+300.
   * - F+305 (write-back of step 302)
     - The next copy is complete and its written bit is set.
   * - F+306
     - ``o_done``.

``vp_mag`` and ``vn_mag`` are valid from F+159 (imb_sync step 155), which is
the read clock of step 158. Elaboration checks stop the build when a read of
another unit comes less than three steps after its export step
(``SYNC_STEP_EXPORT_MAG``, ``SYNC_STEP_EXPORT_VN``, ``MOD_STEP_VN``,
``CC_STEP_EXPORT_VREF_P``), or when a helper result is read outside its
window. The references of an outer tick reach the next apex when that apex
comes at F+306 or later, which every OSR at the default T_HALF gives, and so
does the 440-clock tick of the control datapath harness. A shorter half
period (T_HALF below 6R + 322, doc/seq.rst) makes every tick a late overrun,
and the references then move at the apex after (`References`_).

References
~~~~~~~~~~

Registers r3 to r6 are the next copy of the references. In a clock with
``i_apex`` high and the written bit set, the current copy is loaded from
them and the written bit is cleared, so ``o_exp`` shows the new references
from the clock after the apex. imb_cc reads only the current copy, and its
first tick to use new references is the one after that apex. The written
bit is set by the write of r3 in the clock after the read stage has stopped
(step 302, clock F+305), because step 142 also writes r3. When that write
falls in an apex clock, the bit is set after the apex, so the references
move at the next apex.

An 8-bit count of outer ticks (``OUTER_COUNT_W``) is incremented, modulo
256, at the F of every outer tick, before anything reads it. The references
of outer tick c therefore carry ``ref_tick`` = c, which moves to the current
copy with them. The first outer tick after reset has count 1, and the zero
references of reset have ``ref_tick`` 0. A tick that runs no engine, because
its frame is missing or its phase is not 1, leaves the count alone.

.. list-table::
   :header-rows: 1

   * - Field
     - Next copy
     - Reset
   * - ``id_p_ref``
     - r3
     - 0
   * - ``iq_p_ref``
     - r4
     - 0
   * - ``id_n_ref``
     - r5
     - 0
   * - ``iq_n_ref``
     - r6
     - 0
   * - ``ref_tick``
     - the outer-tick count
     - 0

``ref_cur_valid`` is always 1. The current copy holds zero references from
reset and is only ever replaced by a complete set, so it is valid in every
clock. Assertions check that the write of r3 comes in clock F+305 of an
outer tick, that an apex after that clock finds the written bit set, and
that an apex which came before the write is followed by an apex that finds
it set, so the references of every outer tick move at one of the two apexes
after its F. A reset in the middle of an outer tick leaves the current copy
at zero, and a missing frame leaves it unchanged.

Cross-unit reads
----------------

Every read of another unit's result is checked by an assertion on its valid
bit in the clock of the read.

.. list-table::
   :header-rows: 1

   * - Value
     - Read at
     - Valid bit checked
   * - ``vp``, ``vn`` of ``i_dc_exp``
     - steps 150, 151
     - ``i_dc_exp.valid``
   * - ``vn_d``, ``vn_q``
     - steps 153, 154
     - ``vn_dq_valid``
   * - ``vp_mag``
     - steps 158 to 170
     - ``mag_valid``
   * - ``vn_mag``
     - step 173
     - ``mag_valid``
   * - ``id_n_filt``, ``iq_n_filt``
     - steps 180, 181
     - ``idq_valid``
   * - ``cut_q``, ``cut_q_act``
     - clock S and steps 255 to 264
     - ``cut_valid``
   * - ``cut_d``, ``cut_d_act``
     - step 299
     - ``cut_valid``

imb_cc must have written the cut by clock S. The check on ``cut_valid``
applies when the value read is a non-zero cut or a set flag, so a tick in
which imb_cc reports no cut passes it, and a non-zero cut read without its
valid bit fails it.

A second assertion checks the age of the cut that a clamp uses. In the read
clock of step 299 of outer tick c, with condition 0 set, the clamp not
skipped and ``cut_valid`` high, ``cut_tick`` must equal c - 1 modulo 256,
the count of the references that imb_cc worked on in this tick. The
assertion is armed by the first ``cut_tick`` that imb_cc reports as non-zero
with ``cut_valid``, and disarmed by reset. An imb_cc that drives
``cut_tick`` as the count of the current copy arms it after its first outer
tick, and one that ties the field to zero leaves it idle. The outer test
drives ``cut_tick`` from ``ref_tick`` in every tick, so there the assertion
runs in every clamped outer tick.

Engine inputs
-------------

.. list-table::
   :header-rows: 1

   * - Operand
     - Index
     - Value
   * - ``A_EXT``
     - 0, 1
     - ``vp``, ``vn`` of ``i_dc_exp``
   * - ``A_EXT``
     - 2, 3
     - ``vp_mag``, ``vn_mag``
   * - ``A_EXT``
     - 4, 5
     - ``vn_d``, ``vn_q``
   * - ``A_EXT``
     - 6
     - ``cut_q`` of ``i_cc_exp``
   * - ``A_EXT``
     - 7, 8
     - ``id_n_filt``, ``iq_n_filt`` of ``i_cc_exp``
   * - ``A_EXT``
     - 9
     - ``iq_p_ref`` of the current copy, the iq+ of the last outer tick
   * - ``B_EXT``
     - 0
     - Helper result H, bits 17:0 (w or k, 0 to 65536)
   * - ``B_EXT``
     - 1
     - 65536 - H (1 - w)
   * - ``B_EXT``
     - 2
     - ``|K_NEG|``: bits 17:0 of bank word 15, negated when negative, and
       -2^17 gives 2^17 - 1
   * - ``B_EXT``
     - 3
     - ``q15(r11)``
   * - ``B_EXT``
     - 4
     - ``q15(r12)``
   * - ``B_EXT``
     - 5
     - ``KI_TS_DC`` (bits 17:0 of bank word 2), shifted right by
       ``OUTER_KI_RIDE_SHIFT`` (3, arithmetic) while condition 3 is set, or 0
       while the integrator step is held
   * - limit pair 1
     -
     - (0, 0x7FFF_FFFF), which only clamps from below
   * - limit pair 2
     -
     - (``~L``, ``L``), with L the larger of H (zero-extended to 32 bits)
       and the signed floor in r8
   * - limit pair 3
     -
     - (0, ``IMAX``)
   * - limit pair 4
     -
     - (H, 0x7FFF_FFFF), with H zero-extended to 32 bits
   * - limit pair 5
     -
     - (``~REF_STEP``, ``REF_STEP``)
   * - limit pair 6
     -
     - (0x8000_0000, 0x7FFF_FFFF) when any of f3 to f5 is set, which never
       clamps, and limit pair 2 otherwise
   * - condition 0
     -
     - ``run_r`` and the state is not TRIP
   * - condition 1
     -
     - ``DROOP`` of the configuration latched at F
   * - condition 2
     -
     - the state is SAG
   * - condition 3
     -
     - the state is SAG or RECOVERY

``q15(x)`` rounds a Q12.20 register to Q3.15: ``floor((x + 16) / 32)``,
saturated to [-2^17, 2^17 - 1]. Conditions 4 to 7 and limit pairs 0 and 7 to
15 are zero. Conditions use the state after the evaluation in clock S, which
every predicated step from step 174 on sees.

Controller
----------

In real numbers, with ``vm`` = ``|V+|``, one outer tick computes the
following, in this order.

#. Link error: ``e = Vp + Vn - VDC_REF``. A link above its reference gives a
   positive error and more active current.
#. Normal reactive reference: ``iq_nrm = Q_REF`` with ``DROOP`` clear, and
   ``iq_nrm = K_DROOP (vm - V_REF)`` with ``DROOP`` set. ``Q_REF`` is a
   current. A negative iq+ delivers reactive power and raises the grid
   voltage, so a positive ``K_DROOP`` supports a low grid.
#. Ramp direction: ``iq_nrm - iq_hold`` (r9), with the ``iq_hold`` of the
   last SAG tick. The supervisor reads it in clock S.
#. Sag curve: ``curve = sum over i of CURVE_S_i max(0, CURVE_V_i - vm)``, a
   sum of four hinges. In SAG it is stored as ``iq_hold`` (r2), which keeps
   its value in the other states.
#. Ramp: ``iq_t = (1 - w) iq_hold + w iq_nrm``, ``in_d = (1 - w) K_NEG
   vn_q``, ``in_q = -(1 - w) K_NEG vn_d`` and ``in_mag = (1 - w) |K_NEG|
   |V-|``. The weight w is 0 in SAG, 1 in NORMAL and TRIP, and
   ``ticks / OUTER_RAMP`` in RECOVERY.
#. Limit: ``floor = min(max(I_FLOOR, 0), IMAX)`` and ``room = IMAX - floor``,
   which the engine forms as ``IMAX - I_FLOOR`` clamped to [0, ``IMAX``]
   (r10). With ``s = |iq_t| + in_mag``, ``k = min(1, room / s)``. ``iq_t``,
   ``in_d``, ``in_q`` and ``in_mag`` are multiplied by k, which gives the
   references iq+, id-, iq- and ``|I-|``.
#. Delivered reactive current: ``iq_del = iq+ + cut_q``, the new reference
   moved by the cut that imb_cc made in this tick. Without a cut it is iq+.
#. Negative sequence of the limit: ``|I-|_lim = max(|I-|, |i-f|)`` in SAG
   and RECOVERY and ``|I-|`` in NORMAL and TRIP, where ``|i-f|`` is the
   magnitude of the filtered negative-sequence current of imb_cc
   (``id_n_filt``, ``iq_n_filt``). The engine squares it with the second
   factor rounded to Q3.15 (r13), the helper takes the root, step 248 copies
   ``|I-|`` to r13, and step 250 raises r13 to the root through limit pair 4
   under condition 3. r7 keeps ``|I-|`` for the step test of the next outer
   tick.
#. Available active current: ``d = IMAX - |I-|_lim`` and
   ``id_max = max(sqrt(max(0, (d - iq_del) (d + iq_del))), min(floor, d))``.
   The smaller factor, ``d - |iq_del|``, is the full-precision A operand and
   the other is rounded to Q3.15, so the radicand is exact to half an LSB
   where little active current is left. ``min(floor, d)`` is written to r8
   as ``IMAX - room`` when ``room - |I-|_lim`` is not negative (flag f1
   clear), and as d otherwise.
#. Step test: the clamp is skipped when any of iq+, ``|I-|`` and ``IMAX``
   differs from its value in the last outer tick by more than ``REF_STEP``.
   A difference D skips it when ``D > REF_STEP`` or ``D < -REF_STEP - 2^-20``
   (limit pair 5, whose low limit is the bitwise inverse). The last values
   are the iq+ of the current copy, the ``|I-|`` reference left in r7 and
   the ``IMAX`` left in r9, all 0 after reset.
#. DC-link PI: while condition 0 is low the integrator is set to 0.
   Otherwise ``x = clamp(x + g e, id_max)``, or ``x = x + g e`` in a tick
   whose clamp is skipped, where g is ``KI_TS_DC`` in NORMAL and
   ``KI_TS_DC / 8`` in SAG and RECOVERY (the word shifted right by 3, so
   rounded down), or 0 when ``cut_d_act`` is set and the step ``KI_TS_DC e``
   has the opposite sign of ``cut_d``. The output is
   ``id+ = clamp(KP_DC e + x, id_max)`` in every tick.

The integrator never stays outside the available current for more than one
outer tick, so it cannot wind up at the limit. When the limit releases, the
output follows the error at once. When reactive current takes the available
current away, the integrator is clamped to the new ``id_max``, held step or
not, in the same tick when the change is small and in the next outer tick
after a step.

Step of a reference
~~~~~~~~~~~~~~~~~~~

``cut_q`` belongs to the references that imb_cc used in this tick, which are
those of the last outer tick, so a new iq+ is cut only from the next tick
on. In the tick in which iq+ steps, ``iq_del`` is therefore the new iq+
without its cut, and ``id_max`` can be far below what the cut reference will
leave. A step of ``Q_REF`` to -1.0 pu on a link that cannot carry it gives
``id_max = sqrt(1 - 0.96^2)`` = 0.28 pu in that tick, and 0.9 pu or more once
imb_cc has cut the reactive reference. A clamp in that tick takes the
integrator of ``make test-top_outer_overmod`` from 0.505 to 0.280 pu and
throws away the export that the cut reference allows, and when ``Q_REF``
returns to 0 with the PV source restored the link is then left 31 V above
its reference after 400 ticks. The same holds for a step of ``|I-|`` or
``IMAX``, which moves the current bound of imb_cc.

So in the outer tick of a step the integrator only takes its step, held in
the direction of the cut as below, and it is clamped normally from the next
outer tick, when the cut belongs to the new references. The output id+ is
clamped in the step tick as well, so the references stay within ``IMAX``
for the four ticks in which imb_cc uses them. Clamping one outer tick late
in every tick is not the same. That form (the larger ``id_max`` of this and
the last outer tick) raised the tracking error of
``make test-top_overmod_sag`` after the release of the vector limit from
0.047 to 0.115 pu (bound 0.05), because there iq+ stays put while the cut
moves, and the clamp of that tick is the right one.

Changes below ``REF_STEP`` keep the clamp, because the cut of the last
references still describes the new ones. The droop moves iq+ in every outer
tick, so ``REF_STEP`` must lie above what the droop moves it by. Otherwise
the clamp would be skipped in every outer tick while the grid voltage moves,
and the integrator, which alone moves the link near the PV open-circuit
voltage, would wind up beyond the available current. The recovery ramp
moves iq+ by at most ``|iq_nrm - iq_hold| / OUTER_RAMP`` per outer tick,
0.005 pu with the reset ramp and a 1 pu curve.

Hold against the cut
~~~~~~~~~~~~~~~~~~~~

``cut_d`` and ``cut_q`` are the feasible positive-sequence reference of
imb_cc minus the requested one, so a negative cut means that the reference
asked for more than the stage could deliver. A held integrator step or ramp
step is one that would push the reference further in that direction (the
product of the step and the cut is negative). A step away from the cut is
taken, so the loop leaves the cut as soon as its error turns. Without the
hold the DC-link integrator winds up along a cut that lasts (a night start
on the bare capacitor, a link below what the grid needs), because the
active current that it asks for never flows. The hold acts in every outer
tick, and in a tick whose clamp is skipped after a step it is the only bound
on the integrator step.

After the cut ends, imb_cc returns its reference in use to the request
through a lag (doc/cc.rst), and the cut it reports keeps its sign until the
lag has caught up, so the hold lasts through the return. That is needed. On
the floating-point model of ``make test-model_ride``, a step taken during the
return wound the integrator up against the lag, and the required cases
``overmod_sag`` and ``unbal_a1_scr6_kneg0`` failed (the link of the second
rose to 1,535 V).

The step of the recovery ramp moves iq+ by the sign of ``iq_nrm -
iq_hold``. The supervisor holds the ramp in RECOVERY when ``cut_q_act`` is
set and ``cut_q`` and the ramp direction are non-zero with opposite signs.
A held ramp keeps its tick count and weight, and it does not end RECOVERY in
that tick.

Import floor
~~~~~~~~~~~~

With the whole of ``IMAX`` given to reactive current the active remainder
is zero. A stage without PV then cannot draw the power that its own losses
take from the link, and at night with the droop asking for more than
``IMAX`` capacitive the link drains to a DC undervoltage trip. The limit
therefore scales the reactive parts to ``IMAX - floor`` and keeps at least
the floor (``I_FLOOR``, at most d) for the DC-link loop. The floor scales the
reactive parts only while their sum exceeds ``IMAX - floor``. The reset value
of 0.04 pu was chosen on the loop model to cover the losses of the stage
(doc/tuning.rst), and it costs 0.04 pu of reactive current at the limit.
With ``I_FLOOR`` = 0 the scale is ``IMAX / s`` and ``min(floor, d)`` is 0,
which is exactly the pure reactive priority of the requirements. d falls
below the floor only by the rounding of k.

Because imb_cc can deliver less reactive current than iq+ (a voltage cut of
a capacitive reference) or more (an absorbing current that the grid voltage
forces), ``id_max`` follows the delivered ``iq_del``. While a cut lowers the
reactive current, the references alone can therefore exceed ``IMAX``. The
current bound of imb_cc (``IMAX - |I-|``, doc/cc.rst) keeps the reference in
use within the limit.

The negative-sequence reference is v-dq turned by -90 degrees in the
negative frame and scaled by ``K_NEG``. With a positive ``K_NEG`` the stage
absorbs negative-sequence reactive power, which lowers ``|V-|`` across the
grid impedance, and it exchanges no active power in that sequence. A
reference in phase with v-dq exchanges active power with the link in the
negative sequence and, after the sag clears, follows the V- that its own
current sets up on the grid impedance (doc/tuning.rst, K_NEG and the DC
link).

The sum ``|iq+| + |I-|`` is at most ``IMAX - floor``. While ``|iq_del|`` is
at most d and the root sets ``id_max``, ``id+^2 + iq_del^2 <= d^2``, so the
peak phase current of the delivered reference, ``|(id+, iq_del)| + |I-|``,
stays within ``IMAX``. Otherwise ``|id+|`` is at most the floor, which the
reactive parts leave room for, so ``|(id+, iq+)| + |I-|`` stays within
``IMAX``. Rounding can exceed either bound by up to 1e-4 pu while d is at
least 0.1 pu.
``|I-|`` is taken from ``vn_mag`` of the CORDIC and not from the two
references, which differ from it by the CORDIC error.

The bound holds for the references, but the negative integrators of imb_cc
can drive negative-sequence current that no reference asks for. In a
single-phase sag from 1 pu export at SCR 6 with ``K_NEG`` 0 they leave about
0.05 pu of ``|I-|`` while the reference is zero, and with the whole of
``IMAX`` in the positive sequence the phase current passes 1.1 ``IMAX``. In
SAG and RECOVERY the limit therefore takes the larger of the reference and
the measured magnitude, so the active current leaves room for the current
that flows. On the model of the whole control law (``make test-model_ride``)
the peak phase current of that sag falls from 1.096 to 1.038 pu
(instantaneous 1.130 to 1.052 pu). The balanced sags to 0.5 and 0.2 pu at
SCR 6 and 12 lose 0.002 to 0.023 pu of peak phase current, and their lowest
link rises by 29 to 70 V. The sag recovery with a 20 degree jump has the
radial backstop in 20 ticks and still fails. At the top level the peak phase
current of the single-phase sag is 1.056 pu, bound 1.1 pu
(``make test-top_cut_sag1ph``). The sag recovery with a 20 degree jump has
no tick of the radial backstop after the return (``make test-top_cut_jump20``).

In NORMAL the measured value is left out, because there it fails the night
run at the import floor. The ``cut_night_floor`` case of
``make test-model_ride``, run once with the measured value counted in every
state, left the 5 % band of its 1,400 V reference.

Supervisor
----------

The supervisor evaluates once per outer tick, in clock S. It compares ``vm``
= ``i_sync_exp.vp_mag`` as a signed Q12.20 number with the thresholds of the
configuration region. ``active`` is ``SUP_EN`` and ``run_r`` and a state
other than TRIP.

Each breakpoint i of the envelope has a 16-bit counter. It is incremented,
saturating at 65535, when ``active`` and ``vm < OUTER_ENV_V_i``, and set to 0
otherwise. The envelope runs out when ``active`` and, for some i,
``OUTER_ENV_T_i`` is not 0 and the incremented counter is at least
``OUTER_ENV_T_i``. A breakpoint with ``OUTER_ENV_T_i`` = 0 is disabled.

The next state follows the first row that applies:

.. list-table::
   :header-rows: 1

   * - State
     - Condition
     - Next state
   * - TRIP
     - ``i_tripped`` high
     - TRIP
   * - TRIP
     - ``i_tripped`` low
     - NORMAL
   * - any other
     - ``SUP_EN`` low or ``run_r`` low
     - NORMAL
   * - any other
     - the envelope runs out
     - TRIP
   * - NORMAL
     - ``vm < OUTER_SAG_ENTER``
     - SAG
   * - SAG
     - ``vm > OUTER_SAG_EXIT``
     - RECOVERY
   * - RECOVERY
     - ``vm < OUTER_SAG_ENTER``
     - SAG
   * - RECOVERY
     - the ramp is not held and ``ticks + 1 >= OUTER_RAMP``
     - NORMAL
   * - any
     - otherwise
     - unchanged

``ticks`` (``OUTER_STATE`` bits 31:16) is set to 0 when the state changes,
kept while the ramp is held in RECOVERY, and otherwise incremented,
saturating at 65535. The envelope counters are set
to 0 when the next state is TRIP. In S+1 ``o_sup_change_evt`` is high when
the state changed and ``o_sup_trip_evt`` when it changed to TRIP.

Without a hold RECOVERY thus lasts ``OUTER_RAMP`` outer ticks, with w = 0,
1/RAMP and so on up to (RAMP - 1)/RAMP, and the following NORMAL tick has
w = 1. Every held tick adds one outer tick at the same weight.
``OUTER_RAMP`` = 0 behaves exactly like 1, because the helper divides by
the larger of ``OUTER_RAMP`` and 1. The integrator is held at 0 in TRIP,
and while tripped ``run_r`` is low as well, so the loop restarts from a zero
integrator after the trip is cleared and the gates are enabled again. When
imb_prot does not latch the event (its supervisor source disabled), the
supervisor returns to NORMAL at the next outer tick.

Helper
------

The helper is one shift-subtract unit with a 34-bit subtractor. It runs one
operation at a time, for a fixed number of clocks, and its result H is read
until the next operation starts.

.. list-table::
   :header-rows: 1

   * - Operation
     - Operands
     - Result
     - Clocks
   * - Divide
     - N, D, unsigned 32 bits
     - 65536 when N >= D, else ``floor(N * 65536 / D)``
     - 16
   * - Root
     - R, signed 32 bits
     - ``floor(sqrt(R * 2^20))``, 0 when R < 0
     - 26

An operation started in clock L iterates in clocks L+1 to L+n and its
result is readable from clock L+n+1. The helper yields one bit per clock:
restoring division for the divide, and the digit-by-digit square root over
26 bit pairs (R followed by 20 zero bits) for the root. The root of a Q12.20
radicand is therefore a Q12.20 magnitude.

The operands of the three operations are:

.. list-table::
   :header-rows: 1

   * - Start
     - Operation
     - Operands
   * - F+177
     - Divide
     - N = ``ticks``, D = max(``OUTER_RAMP``, 1) in RECOVERY, N = 0, D = 1 in SAG,
       N = D = 1 in NORMAL and TRIP, all after the evaluation
   * - F+205
     - Divide
     - N = r10 (room), D = r9 (s)
   * - F+226
     - Root
     - R = r13 (square of the measured ``|I-|``)
   * - F+273
     - Root
     - R = r13

Arithmetic
----------

The engine rounds each product half up at its own shift and saturates the
sum as doc/engine.rst describes. The schedule below is the complete
definition of the unit's arithmetic, in the notation of doc/cc.rst:
``rN`` for register N, ``ext N`` for an ``A_EXT`` or ``B_EXT`` input,
``bank N`` for bank word N, ``one`` for ``A_ONE`` and ``imm V`` for the
immediate. ``cN = V`` is a predicate on unit condition N and ``fN = V`` one
on engine flag N. Rows with ``nop`` are bubbles.

.. _outer-schedule:

=======  =====  =======  ==========  =====  ====  =====  =========  ========  ===========================
Step     Op     A        B           Shift  Dest  Clamp  Predicate  Flag      Result
=======  =====  =======  ==========  =====  ====  =====  =========  ========  ===========================
0-139    nop    -        -           -      -     -      -          -         bubble
140      start  bank 6   imm 65536   16     -     -      -          -         -
141      add    r9       imm -65536  16     -     5      -          clamp f3  step of IMAX
142      start  r7       imm 65536   16     r3    -      -          -         last magnitude of I-
143-149  nop    -        -           -      -     -      -          -         bubble
150      start  ext 0    imm 65536   16     -     -      -          -         -
151      add    ext 1    imm 65536   16     -     -      -          -         -
152      add    bank 0   imm -65536  16     r0    -      -          -         link error e
153      start  ext 4    bank 15     14     r6    -      -          -         K_NEG vn_d
154      start  ext 5    bank 15     14     r5    -      -          -         K_NEG vn_q
155      nop    -        -           -      -     -      -          -         bubble
156      start  r6       imm -65536  16     r6    -      -          -         minus K_NEG vn_d
157      nop    -        -           -      -     -      -          -         bubble
158      start  ext 2    imm 65536   16     -     -      -          -         -
159      add    bank 5   imm -65536  16     r9    -      -          -         vm minus V_REF
160      start  bank 3   imm 65536   16     r8    -      c1 = 0     -         iq_nrm from Q_REF
161      nop    -        -           -      -     -      -          -         bubble
162      start  r9       bank 4      14     r8    -      c1 = 1     -         iq_nrm from droop
163      start  bank 7   imm 65536   16     -     -      -          -         -
164      add    ext 2    imm -65536  16     r10   1      -          -         hinge 0
165      start  bank 8   imm 65536   16     -     -      -          -         -
166      add    ext 2    imm -65536  16     r11   1      -          -         hinge 1
167      start  bank 9   imm 65536   16     -     -      -          -         -
168      add    ext 2    imm -65536  16     r12   1      -          -         hinge 2
169      start  bank 10  imm 65536   16     -     -      -          -         -
170      add    ext 2    imm -65536  16     r13   1      -          -         hinge 3
171      start  r8       imm 65536   16     -     -      -          -         -
172      add    r2       imm -65536  16     r9    -      -          -         iq_nrm minus iq_hold
173      start  ext 3    ext 2       14     r7    -      -          -         K_NEG magnitude of V-
174      start  r10      bank 11     14     -     -      -          -         -
175      add    r11      bank 12     14     -     -      -          -         -
176      add    r12      bank 13     14     -     -      -          -         -
177      add    r13      bank 14     14     r2    -      c2 = 1     -         iq_hold
178      start  bank 6   imm 65536   16     -     -      -          -         -
179      add    bank 16  imm -65536  16     r10   3      -          -         room
180      start  ext 7    imm 65536   16     r11   -      -          -         filtered id- of imb_cc
181      start  ext 8    imm 65536   16     r12   -      -          -         filtered iq- of imb_cc
182-184  nop    -        -           -      -     -      -          -         bubble
185      start  r11      ext 3       15     -     -      -          -         -
186      add    r12      ext 4       15     r13   1      -          -         measured magnitude squared
187-192  nop    -        -           -      -     -      -          -         bubble
193      start  r2       ext 1       16     -     -      -          -         -
194      add    r8       ext 0       16     r4    -      -          sign f0   iq_t
195      start  r7       ext 1       16     r7    -      -          -         in_mag
196      start  r5       ext 1       16     r5    -      -          -         in_d
197      start  r6       ext 1       16     r6    -      -          -         in_q
198      start  r4       imm 65536   16     -     -      -          -         -
199      add    r7       imm 65536   16     r9    -      f0 = 0     -         s for iq_t >= 0
200      start  r4       imm -65536  16     -     -      -          -         -
201      add    r7       imm 65536   16     r9    -      f0 = 1     -         s for iq_t < 0
202      start  one      imm 0       0      r1    -      c0 = 0     -         hold integrator at zero
203-220  nop    -        -           -      -     -      -          -         bubble
221      start  r7       ext 0       16     r7    -      -          -         magnitude of I-
222      start  r4       ext 0       16     r4    -      -          -         iq+ reference
223      start  r5       ext 0       16     r5    -      -          -         id- reference
224      start  r6       ext 0       16     r6    -      -          -         iq- reference
225      nop    -        -           -      -     -      -          -         bubble
226      start  r7       imm 65536   16     -     -      -          -         -
227      add    r3       imm -65536  16     -     5      -          clamp f4  step of the magnitude of I-
228      start  r4       imm 65536   16     -     -      -          -         -
229      add    ext 9    imm -65536  16     -     5      -          clamp f5  step of iq+
230-247  nop    -        -           -      -     -      -          -         bubble
248      start  r7       imm 65536   16     r13   -      -          -         magnitude of I- for the limit
249      nop    -        -           -      -     -      -          -         bubble
250      start  r7       imm 65536   16     r13   4      c3 = 1     -         measured magnitude above it
251-252  nop    -        -           -      -     -      -          -         bubble
253      start  bank 6   imm 65536   16     -     -      -          -         -
254      add    r13      imm -65536  16     r9    -      -          -         available current d
255      start  r4       imm 65536   16     -     -      -          -         -
256      add    ext 6    imm 65536   16     -     -      -          sign f2   -
257      start  r10      imm 65536   16     -     -      -          -         -
258      add    r13      imm -65536  16     -     -      -          sign f1   -
259      start  r9       imm 65536   16     -     -      -          -         -
260      add    r4       imm -65536  16     -     -      -          -         -
261      add    ext 6    imm -65536  16     r11   -      -          -         d minus delivered iq
262      start  r9       imm 65536   16     -     -      -          -         -
263      add    r4       imm 65536   16     -     -      -          -         -
264      add    ext 6    imm 65536   16     r12   -      -          -         d plus delivered iq
265      start  bank 6   imm 65536   16     -     -      -          -         -
266      add    r10      imm -65536  16     r8    -      f1 = 0     -         floor
267      start  r9       imm 65536   16     r8    -      f1 = 1     -         d below the floor
268      start  r12      ext 3       15     r13   1      f2 = 1     -         radicand for iq < 0
269      start  r11      ext 4       15     r13   1      f2 = 0     -         radicand for iq >= 0
270-274  nop    -        -           -      -     -      -          -         bubble
275      start  bank 6   imm 65536   16     r9    -      -          -         IMAX for the next step test
276-297  nop    -        -           -      -     -      -          -         bubble
298      start  r1       imm 65536   16     -     -      -          -         -
299      add    r0       ext 5       20     r1    6      c0 = 1     -         integrator x
300      start  r0       bank 1      14     -     -      -          -         -
301      nop    -        -           -      -     -      -          -         bubble
302      add    r1       imm 65536   16     r3    2      -          -         id+ reference
=======  =====  =======  ==========  =====  ====  =====  =========  ========  ===========================

The table is the constant ``OUTER_TABLE`` in rtl/pkg/imb_sched_outer.svh,
and the outer test compares the two row by row.

``B_EXT`` 0 and 1 hold w at steps 193 to 197 and k at steps 221 to 224,
limit pair 4 holds the root of the measured ``|I-|`` at step 250, and limit
pairs 6 and 2 hold ``id_max`` at steps 299 and 302. ``B_EXT``
3 and 4 are read only at steps 185, 186, 268 and 269, at least four steps
after the writes of r11 and r12. Assertions check the helper reads in their
read or write-back
clock. Step 250 reads the root of the measured ``|I-|`` that the helper took
from r13 at step 225, although steps 248 and 250 write r13 again, because the
helper holds its result until the next start. A model that forms the root
from r13 when step 250 runs therefore gets it wrong.

Registers and flags
-------------------

.. list-table::
   :header-rows: 1

   * - Registers
     - Content
   * - r0
     - Link error e
   * - r1
     - DC-link integrator x (kept between ticks)
   * - r2
     - ``iq_hold``, the curve of the last SAG tick (kept between ticks)
   * - r3
     - The ``|I-|`` of the last outer tick from step 142 to step 227, then
       the next copy of id+ from step 302
   * - r4 to r6
     - Next copy of iq+, id- and iq- (r4 holds ``iq_t`` and r5, r6 the
       unlimited negative sequence before steps 223 and 224)
   * - r7
     - ``|I-|`` of the last outer tick up to step 142, then ``in_mag``, then
       ``|I-|`` (kept between ticks)
   * - r8
     - ``iq_nrm``, then ``min(floor, d)``
   * - r9
     - ``IMAX`` of the last outer tick up to step 141, then ``vm - V_REF``,
       then ``iq_nrm - iq_hold``, then s, then d, then ``IMAX`` from step 275
       (kept between ticks)
   * - r10
     - Hinge 0, then room
   * - r11 to r13
     - Hinges 1 to 3, then the filtered id- and iq- in r11 and r12 and their
       squared magnitude in r13, then ``|I-|_lim`` in r13 (steps 248 to 258),
       then ``d - iq_del`` in r11, ``d + iq_del`` in r12 and the radicand in
       r13

The register file has 14 entries (``OUTER_N_REGS``), and every register
resets to 0. The engine flags are f0, the sign of ``iq_t``, f1, the sign of
``room - |I-|_lim``, f2, the sign of ``iq_del``, and f3, f4 and f5, the step
tests of ``IMAX``, ``|I-|`` and iq+ (set when limit pair 5 clamps). Flags f6
and f7 stay 0.

Beside the engine the step test adds 16 flops to the unit: the 8-bit count
of outer ticks and the ``ref_tick`` of the current copy. The last iq+ is the
current copy, and the last ``|I-|`` and ``IMAX`` stay in r7 and r9 between
outer ticks, so the test needs no register of its own, and it runs on the
engine's own adder with no new multiplier.

Reset and the first tick
------------------------

After reset every register, flag, counter and the helper are 0, the state is
NORMAL, the written bit is clear and the current copy holds zero references
with ``ref_cur_valid`` set and ``ref_tick`` 0. Because the last ``IMAX`` is
0, the first outer tick after reset skips the clamp of the integrator,
which is 0 or held at 0 while the gates are off. A reset in the middle of a tick abandons it:
the engine and the helper stop, and no event is raised for it. An
``i_start`` in the first clock after the reset ends is accepted.

Tuning
------

The two halves of the testbench link are 10 mF each, so the link is 5 mF.
With the bases of doc/testbench.rst (563.4 V, 1 MVA) and the link at its
reference of 2.0 pu (1,127 V), one pu of id+ at vd = 1 pu discharges the link
at ``1 MW / (5 mF x 1,127 V x 563.4 V) = 315`` pu per second. The plant from
id+ to Vp + Vn is therefore -315 / s.

``KP_DC`` = 1.3 and ``KI_TS_DC`` = 0.120 per outer tick (480 / s) put the
crossover on the bare capacitor at 507 rad/s (81 Hz). The PI zero lies at
369 rad/s and costs 36 degrees there. The delay from the sampled link to the
applied current is about 0.7 ms (one tick to the apex, half an outer tick of
hold and the current loop), 20 degrees at the crossover, so the phase margin
is about 34 degrees. In a sag to 0.5 pu the plant gain halves and the
integral gain is an eighth (below), so the crossover falls to about
210 rad/s with a phase margin of about 69 degrees.

Near its open-circuit voltage the PV source of the testbench changes its
current by about 12 A per volt. Over the 5 mF link that is a pole at about
2,400 rad/s, far above the crossover, and the proportional path keeps only
``315 KP_DC / 2,400`` of its gain, so the link moves with the integrator.
After a trip the integrator restarts from zero and must ramp up to the whole
PV export (0.55 pu in ``top_restart_voc``) before the link comes down to its
reference. The integral gain is therefore set by the restart, which must
bring the link within 2 % of its reference within six time constants of the
crossover (189 ticks for these gains). A faster crossover shortens that
bound as well, so raising both gains together does not help. The search on
the model of the whole law (Tuning, DC-link gains) gives ``KI_TS_DC``
0.120, the smallest integral gain of the search with which the restart meets
its bound, and ``KP_DC`` 1.3, with which every required case that passed
with the former gains still passes. Note that the word range of
``KI_TS_DC`` ends at 0.125, so the reset value leaves little room above it. These gains replace
1.0 and 0.020, with which the restart settled only at tick 1,098 of the
model, and 0.30 and 1.76e-3 before them.

In SAG and RECOVERY the integral gain is an eighth of ``KI_TS_DC`` (0.015
per outer tick with the reset value). A sag and its return move the link by
hundreds of volts within a few milliseconds, because the grid voltage steps
against the converter voltage, and the full gain winds the integrator up on
that error. The export that follows then drains the link. With the full gain
in every state the return of the balanced 0.5 pu sag on the bare capacitor
took the link of ``make test-top_sag_bare`` from 1,353 V down to 845.5 V, and
the DC undervoltage of 1.5 pu tripped the stage 15 ms after the return. On
the model of the whole law the same sag fell to 619 V, and the unbalanced
sag to 0.3, 0.7 and 1.0 pu at SCR 3 with ``K_NEG`` 2.5, a reported case,
no longer returned to NORMAL. With an eighth of the gain the bare-capacitor
sag stays above 1,014 V and is within 2 % from tick 458, and both reported
unbalanced sags at SCR 3 with ``K_NEG`` 2.5 return to NORMAL. The restart,
the night start and the release of ``IMAX`` run in NORMAL and keep the full
gain. A shift by 2 (a quarter) keeps the bare-capacitor sag above 965 V but
loses both reported cases again.

The settling bound of the other top-level tests (within 2 % of the reference
from 990 ticks after a release, Top-level testbench) was set as six time
constants of the 97 rad/s crossover of the gains before 1.0 and 0.020. It is
kept as the bound of those tests and has not been derived again.

Defaults that matter after reset:

* The supervisor is enabled, enters SAG below 0.9 pu and leaves it above
  0.95 pu, and ramps back over 200 outer ticks (50 ms).
* The curve gives ``iq+ = -2 (0.9 - |V+|)`` from 0.9 pu down to 0.4 pu and
  -1.0 pu below, so a sag injects reactive current.
* The envelope trips after 150 ms below 0.15 pu or 1 s below 0.45 pu. A
  balanced sag to 0.5 pu never trips, whatever its length.
* ``IMAX`` is 1.0 pu and ``K_NEG`` is 0, which gives balanced currents.
* ``REF_STEP`` is 0.0625 pu. In the droop case of the floating-point model
  (``K_DROOP`` 2.0, grid steps to 1.05 and 0.95 pu at SCR 6) iq+ changes by
  at most 0.0079 pu between outer ticks and the clamp is never skipped
  after the first outer tick (``make test-model_outer``). With a larger
  ``K_DROOP`` or a grid that moves faster, check that the droop stays below
  ``REF_STEP``, or the clamp is skipped in every outer tick and the
  integrator winds up beyond the available current.

Verification
------------

The outer test (``make test-outer``) runs imb_outer alone with its engine
and drives the frame strobe, the tick phase, the apex and the exports of the
other units directly. Each case checks its own expectation, written from this
page in real numbers, and logs every outer tick. The test script then checks
this page against the compiled table and bank and replays every logged tick
through the engine model with the side logic above, which must match the
register file, the flags, the supervisor state and the references bit for
bit.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``helper``
     - The helper against exact integer division and square root on edge
       values and 4,000 random operands, with its fixed clock count
   * - ``supervisor``
     - Every transition of the table, the envelope of each breakpoint,
       ``OUTER_RAMP`` of 0 and 1 with a negative-sequence gain, ``SUP_EN``
       and run low, both events, and a host clear (F+40) and a threshold
       write (F+100) between F and S, which take effect at the next F
   * - ``limit``
     - Pure reactive priority (``I_FLOOR`` 0) with and without the negative
       sequence, the scale of both reactive parts and ``id_max``, the bound
       on the peak current, ``IMAX`` of 1.4 pu, a measured ``|I-|`` of
       0.3 pu counted in SAG and left out in NORMAL
   * - ``floor``
     - ``I_FLOOR`` at its reset value in a deep sag, 0, above the remainder
       (0.5 pu), below 0 and above ``IMAX``, the floor setting ``id_max``
       when the delivered iq leaves no room, and the floor with the negative
       sequence scaled in
   * - ``dcloop``
     - The PI against its equations, the integrator clamp at the limit and
       its release, Q set-point and droop
   * - ``cut``
     - The integrator step held against a cut of id+ in each direction and
       taken away from it, a negative gain, a cut without its flag, a held
       integrator clamped by a new limit, the limit from the delivered iq
       (less and more reactive current than iq+), and the recovery ramp
       held in its middle and at its end
   * - ``hold``
     - Integrator held at zero while ``run`` is low or the state is TRIP,
       release in the first tick
   * - ``skip``
     - The clamp skipped for one outer tick after a ``Q_REF`` step with and
       without the cut that imb_cc reports from the next tick, after an
       ``IMAX`` step and after a ``|I-|`` step in SAG, kept under an
       ``IMAX`` change of 0.03 pu and a droop that moves iq+ by 0.03 pu a
       tick, and ``REF_STEP`` of 0x7FFF_FFFF and 0
   * - ``reset``
     - State after reset, the first tick, a reset in mid-tick and a strobe
       in the first clock after it, references moved only at the apex

.. list-table:: Results of ``make test-outer``
   :header-rows: 1

   * - Case
     - Outer ticks replayed bit for bit
     - Figure
   * - ``helper``
     - none (helper alone)
     - 4,110 operations exact, 16 and 26 clocks
   * - ``supervisor``
     - 121
     - every transition as the table gives it, host writes after F used
       from the next F
   * - ``limit``
     - 112
     - peak current above ``IMAX`` by at most 1.5e-6 pu
   * - ``dcloop``
     - 149
     - integrator within 1e-5 pu of ``id_max`` at the limit
   * - ``cut``
     - 86
     - held steps exactly kept, id+ within 1e-4 pu of the delivered-iq limit
   * - ``floor``
     - 47
     - iq+ within 2e-4 pu and id+ within 1e-4 pu of each case
   * - ``hold``
     - 40
     - integrator exactly 0 while stopped and in TRIP
   * - ``reset``
     - 23
     - four resets in mid-tick, state and references zero after each
   * - ``skip``
     - 129
     - integrator kept in each step tick and within 1e-4 pu of the cut
       remainder in the next, skip of the unit equal to the page's in
       every outer tick of every case

Every case also checks the skip decision of the unit against the
equations, the ``ref_tick`` of the current copy against a count of its own
after every apex, and that neither the references nor ``ref_tick`` move
before the apex. It drives ``cut_tick`` from ``ref_tick`` as imb_cc must, so
the assertion on the age of the cut runs in every clamped outer tick.

The control datapath harness (``make test-ctrl_random``) runs imb_outer in
every fourth tick of its three random runs, 1,125 outer ticks in all, and
the integer model of doc/model.rst matches them bit for bit, the clamp
skipped or not. imb_cc there ties ``cut_tick`` to 0, so the assertion on the
age of the cut stays idle in that test. imb_seq does
not check ``o_done``, because the unit is off the latency path. The
assertions on the apex report an outer tick whose references are not
written in time.
The closed-loop behaviour of the DC-link loop and the balanced-sag matrix
are measured by the top-level tests, not here. The skip of the clamp changes
what these four of them see, and each also matches the integer model bit for
bit on its tick log. The figures below come from one run of each target
with the reset DC-link gains of `Tuning`_ (1.3 and 0.120, an eighth of the
integral gain in SAG and RECOVERY).

.. list-table:: Top-level tests of the DC-link clamp
   :header-rows: 1

   * - Test
     - Bound
     - Result
   * - ``make test-top_outer_overmod``
     - Link at least 10 V closer to its 1,126.8 V reference, or within 1 %,
       400 ticks after ``Q_REF`` returns to 0
     - 994.2 V to 1,125.9 V
   * - ``make test-top_overmod_sag``
     - Cut and vector limit clear within 990 ticks of the release, grid
       current within 0.05 pu of the references from 40 ticks later, link
       within 2 % at the end
     - Clear from tick 272, 0.031 pu, 0.1 %
   * - ``make test-top_outer_windup``
     - Link within 2 % of its reference from tick 990 after ``IMAX`` returns
       to 1.0 pu
     - From tick 98
   * - ``make test-top_droop``
     - Change of iq+ within 10 % of ``K_DROOP`` times the change of ``|V+|``
     - 1.17 % off up, 0.41 % off down, no SAG, no trip

The model test (``make test-model_outer``) runs the integer model of the
control tick for two runs of 2,400 ticks with a new outer bank, ``I_FLOOR``
among its words, every 48 ticks, one without a cut and one in which a stub
of imb_cc reports a random cut in every outer tick. In both runs a second
stub of imb_cc reports random filtered negative-sequence currents of up to
0.5 pu, zero in a third of the outer ticks. It checks every outer tick
against the real-number equations of this page (id+ squared within 5e-4,
iq+, id- and iq- within 2e-4 pu, relative to the reactive sum above 1 pu)
and the peak current above within 1e-4 pu, and it fails when the measured
``|I-|`` never sets the limit in SAG or RECOVERY. ``REF_STEP`` is drawn from
its reset value, 0, 0x7FFF_FFFF and values up to 0.5 pu, and a skip decision
that differs from the equations fails the test unless the step lies within
1e-4 pu of ``REF_STEP``. The test fails as well when the clamp is skipped
in no outer tick or in every one. It then runs the droop case of the
floating-point model of the whole law and fails when iq+ changes by more
than half the reset ``REF_STEP`` between outer ticks or the clamp is skipped
after the first outer tick.
