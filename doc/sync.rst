Grid synchronisation
====================

imb_sync finds the phase, frequency and sequence components of the grid
voltage. It calibrates the three grid voltages, runs a dual second-order
generalised integrator (DSOGI) on their alpha-beta components, separates the
positive and the negative sequence, and transforms both into dq with the
angle that it predicted in the previous tick. The CORDIC turns v+dq into the
phase error and the magnitude of V+, a PI controller with a frequency clamp
and anti-windup closes the loop, and the angle of the next tick and the
modulation angle are rotated into sin and cos for imb_cc and imb_mod. The
unit also normalises the spare channel 11 for the fault recorder. All
arithmetic runs on the unit's own engine (doc/engine.rst) through a fixed
table of 293 steps. Comparisons, counters and flags sit in side logic beside
the engine and act on it only through conditions on predicated write-back.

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
     - Frame strobe F. Must not be asserted before ``o_done`` of the previous
       tick.
   * - ``i_frame``
     - in
     - ``frame_t``
     - Raw words of channels 0 to 2 and 11 and the normalisation word.
       Channels 0 to 2 must hold from F+1 to F+7, channel 11 and the
       normalisation word from F+1 to F+55.
   * - ``i_run``
     - in
     - logic
     - Gates enabled and not tripped. Wired to condition 0, which the table
       does not use, so the loop runs whether or not the converter switches.
   * - ``i_coef``
     - in
     - ``sync_coef_t``
     - Active bank (doc/regs_sync.rst). Must hold from F to ``o_done``.
   * - ``o_cordic_req``, ``o_cordic_mode``, ``o_cordic_x``, ``o_cordic_y``,
       ``o_cordic_z``
     - out
     - logic, ``cordic_mode_e``, ``q_t``
     - CORDIC request in the own slots. The operands are zero outside a
       request.
   * - ``i_cordic_valid``, ``i_cordic_owner``, ``i_cordic_x``,
       ``i_cordic_y``, ``i_cordic_z``
     - in
     - logic, ``cordic_owner_e``, ``q_t``
     - CORDIC result. A result is taken only when it is valid, owned by
       ``OWN_SYNC`` and arrives exactly ``CORDIC_LAT`` clocks after an own
       request.
   * - ``o_exp``
     - out
     - ``sync_exp_t``
     - v+dq, v-dq, both sequences in alpha-beta, both magnitudes, the
       current copies of omega, sin and cos, and their valid bits.
   * - ``o_flags``
     - out
     - ``sync_flags_t``
     - Locked, phase jump, loss of sync and frequency clamp.
   * - ``o_norm[2:0]``
     - out
     - ``q_t``
     - Normalised va, vb, vc (r0 to r2) for the auto offset. They change at
       the write-back of steps 1, 4 and 6.
   * - ``o_norm_spare``
     - out
     - ``q_t``
     - Normalised channel 11 (r18) for the fault recorder. It holds
       channel 11 of the frame from F+58 to F+32 of the next tick (see
       `Timing`_).
   * - ``o_done``
     - out
     - logic
     - One clock at F+296, the done of the engine. The flags of the tick are
       valid from this clock.

Timing
------

F is the clock in which ``i_start`` is asserted. Step k reads its operands in
clock F+1+k and writes back in clock F+3+k, so its result is in the register
file from clock F+4+k. The engine is busy from F+1 to F+295 and signals done
in F+296, which is also ``o_done`` (``SYNC_N_STEPS`` + 3, the clock that
imb_seq expects). The flags are updated at the end of F+295, the write-back
clock of the last step, so they are valid with ``o_done``.

The exports of the same tick are the engine registers themselves. Their
valid bits are cleared at the end of clock F (so they read 0 from F+1) and
set at the end of the write-back clock of their export step. A consumer step
j may read a value when j is at least the export step plus three.

.. list-table::
   :header-rows: 1

   * - Result
     - Registers
     - Valid bit
     - Export step
     - Valid from
   * - ``vp_alpha``, ``vp_beta``, ``vn_alpha``, ``vn_beta``
     - r23, r24, r25, r26
     - ``v_ab_valid``
     - 45 (``SYNC_STEP_EXPORT_VAB``)
     - F+49
   * - ``vp_d``, ``vp_q``
     - r27, r28
     - ``vp_dq_valid``
     - 49 (``SYNC_STEP_EXPORT_VP``)
     - F+53
   * - ``vn_d``, ``vn_q``
     - r29, r30
     - ``vn_dq_valid``
     - 53 (``SYNC_STEP_EXPORT_VN``)
     - F+57
   * - ``vp_mag``, ``vn_mag``
     - r32, r33
     - ``mag_valid``
     - 155 (``SYNC_STEP_EXPORT_MAG``)
     - F+159

Step 54 normalises channel 11 into r18 after the last read of r18 at step
36, so ``o_norm_spare`` shows channel 11 of the frame from F+58 to F+32 of the
next tick, when step 29 writes the partial x2 of the beta axis there again.
The next apex comes at least 6R + 40 clocks, so at least 232 clocks, after F
(Measurement unit page, Frame strobe). The fault recorder samples its
observation words in the apex clock, so it always records channel 11 of the
frame. An assertion in imb_ctrl fails when an apex comes before F+58.

Note that ``vp_d`` is written at step 47 and ``vp_mag`` at step 129, before
their valid bits are set, and that the sequences in alpha-beta are written
at steps 39 to 45 in the order ``vp_beta``, ``vn_beta``, ``vp_alpha``,
``vn_alpha``. imb_cc reads them for the capacitor current at the
fundamental.

Values that cross a tick have a next copy, written during tick k, and a
current copy, which the consumers read in tick k+1. In the clock of F every
current copy is loaded from its next copy and every current valid bit from
the written bit of its next copy, and the written bits are cleared. An
assertion fails at F if a next copy was not written in the tick before.

.. list-table::
   :header-rows: 1

   * - Current copy
     - Next copy written
     - Valid bit
     - Reset value
   * - ``omega_cur``
     - write-back of step 132 (r34), F+135
     - ``omega_cur_valid``
     - 0x0010_0000 (1.0 pu)
   * - ``cos_cur``, ``sin_cur``
     - CORDIC result of slot 5, F+262
     - ``trig_cur_valid``
     - 0x1_0000 (1.0) and 0
   * - ``cos_mod_cur``, ``sin_mod_cur``
     - CORDIC result of slot 6, F+290
     - ``trig_mod_cur_valid``
     - 0x1_0000 (1.0) and 0

Reset loads both copies with the reset value and sets every current valid
bit and every written bit, so the first F after reset moves the reset values
again and tick 0 runs with cos 1, sin 0 and omega 1.0 pu, all valid.
``omega_cur`` in tick k is omega(k-1), the value that the DSOGI of tick k
also uses. ``cos_cur`` and ``sin_cur`` in tick k belong to theta(k|k-1), the
angle that Park uses in the same tick.

CORDIC slots
------------

imb_sync owns rows 2, 3, 5 and 6 of ``CORDIC_SLOTS``. A request is raised
for exactly the one clock F+offset, and its result arrives ``CORDIC_LAT``
(26) clocks later.

.. list-table::
   :header-rows: 1

   * - Row
     - Request
     - Mode
     - x, y, z
     - Result taken
   * - 2
     - F+100
     - ``CORDIC_VEC``
     - r27, r28, 0
     - F+126: x to ``ext 3`` (abs(V+)), z to ``ext 4`` (angle)
   * - 3
     - F+128
     - ``CORDIC_VEC``
     - r29, r30, 0
     - F+154: x to ``ext 5`` (abs(V-))
   * - 5
     - F+236
     - ``CORDIC_ROT``
     - 1.0, 0, r38 wrapped
     - F+262: x to ``cos_nxt``, y to ``sin_nxt``
   * - 6
     - F+264
     - ``CORDIC_ROT``
     - 1.0, 0, r39 wrapped
     - F+290: x to ``cos_mod_nxt``, y to ``sin_mod_nxt``

"Wrapped" means bits 19:0 of the register sign-extended to 32 bits, which is
the same angle in [-0.5, 0.5) turns. Rotation results are rounded to Q2.16
as ``floor((v + 8) / 16)``, saturated to [-2^17, 2^17 - 1]. The rounded
values are the next copies, and the table copies them into r40 to r43 so the
register file shows them. The vectoring results are held in the unit until
the next result of the same slot.

Signal chain
------------

In real numbers, with the bank values of doc/regs_sync.rst, one tick
computes the following, in this order. The schedule below fixes every
rounding.

#. Calibration of each phase p: ``n_p = raw_p * mant / 2^shift`` (r0 to r2),
   ``v_p = (n_p - ofs_p) * gain_p`` (r6 to r8).
#. Clarke: ``alpha = (2 va - vb - vc) / 3``, ``beta = (vb - vc) / sqrt 3``
   (r9, r10). These values are used by the DSOGI in the next tick.
#. DSOGI of each axis, with ``w = omega(k-1) * w_step`` (r34 times bank word
   12, in radians per tick) and ``u(k-1)`` the axis input of the previous
   tick:

   * ``x1(k) = x1 + w * (dsogi_k * (u(k-1) - x1) - x2 - w/2 * u(k-1))``
   * ``x2(k) = x2 + w/2 * (x1 + x1(k))``

   where ``x1`` and ``x2`` on the right are the values of tick k-1.
#. Sequences: ``v+a = (x1a - x2b) / 2``, ``v+b = (x2a + x1b) / 2``,
   ``v-a = (x1a + x2b) / 2``, ``v-b = (x1b - x2a) / 2``.
#. Park with theta(k|k-1): ``v+d = v+a cos + v+b sin``,
   ``v+q = v+b cos - v+a sin`` in the positive frame, and
   ``v-d = v-a cos - v-b sin``, ``v-q = v-a sin + v-b cos`` in the negative
   frame, which turns at -theta. In steady state both pairs are constant.
#. Spare channel: ``n_11 = raw_11 * mant / 2^shift`` (r18), as in item 1.
   It feeds no loop.
#. Vectoring of v+dq gives the phase error ``e = atan2(v+q, v+d)`` in turns
   and abs(V+). The phase error is written as zero instead when abs(V+) is
   below ``v_min``, so the PLL holds its frequency while the voltage is too
   low to measure. Vectoring of v-dq gives abs(V-).
#. PLL: ``omega(k) = clamp(I + kp * e + ki * e)`` to
   [``freq_lo``, ``freq_hi``]. The clamp flag f0 records whether the clamp
   acted. Then, only when f0 is clear, ``I = clamp(I + ki * e)`` to the same
   limits. While the output is clamped the integrator stops.
#. Prediction: ``theta(k+1|k) = theta(k|k-1) + omega(k) * theta_step``,
   wrapped to [-0.5, 0.5) turns by subtracting or adding one turn.
#. Modulation angle: ``theta(k+1|k) + 1.5 * omega(k) * theta_step``, which is
   the middle of the carrier half period in which imb_mod's duty of tick k+1
   is applied.
#. Rotations of both angles for tick k+1, as listed in `CORDIC slots`_.

The DSOGI discretisation was chosen for its behaviour at 16 kHz. The in-phase
integrator is explicit Euler driven by the previous sample, with the input
gain reduced by ``w^2/2``, and the quadrature integrator uses the trapezoidal
rule. At the tuned frequency the in-phase output then has unit gain and zero
phase up to terms in ``w^4`` (below 2e-5 at 50 Hz), and the quadrature output
lags it by exactly 90 degrees with gain ``(w/2) cot(w/2)`` (0.99997). The two
outputs are exactly orthogonal, so the sequence separation leaks less than
2e-5 of one sequence into the other. The poles lie at a radius of 0.986 per
tick with ``dsogi_k`` = sqrt 2, a time constant of about 4.5 ms. Because the
DSOGI of tick k only uses inputs up to tick k-1, it can run in the first
steps of the tick, before Clarke has written the new sample.

Two states keep 28 fraction bits instead of 20 (Q4.28): the PLL integrator
r35 and the angle r37. In Q12.20 a per-tick angle step can only change by
2^-20 turns, which is 3e-4 pu of frequency, and ``ki * e`` rounds to zero
below a phase error of 4e-5 turns, so the loop would dither. The step
``r35 * 1.0`` at shift 24 and the step ``r37 * 1.0`` at shift 24 return them
to Q12.20 where other steps need them.

Engine inputs
-------------

.. list-table::
   :header-rows: 1

   * - Operand
     - Index
     - Value
   * - ``A_EXT``
     - 0 to 2
     - Raw words of channels 0 to 2 (va, vb, vc), 26 bits sign-extended to 32.
   * - ``A_EXT``
     - 3, 4
     - Magnitude and angle of the v+dq vectoring (slot 2).
   * - ``A_EXT``
     - 5
     - Magnitude of the v-dq vectoring (slot 3).
   * - ``A_EXT``
     - 6, 7
     - ``cos_nxt``, ``sin_nxt`` sign-extended (Q2.16 in a 32-bit word).
   * - ``A_EXT``
     - 8, 9
     - ``cos_mod_nxt``, ``sin_mod_nxt`` sign-extended.
   * - ``A_EXT``
     - 10
     - Raw word of channel 11 (spare), 26 bits sign-extended to 32.
   * - ``B_EXT``
     - 0
     - ``i_frame.norm.mant`` (always below 2^17, so positive).
   * - ``B_EXT``
     - 1, 2, 3
     - ``cos_cur``, ``sin_cur`` and ``-sin_cur`` (Q2.16).
   * - ``shift_ext``
     -
     - ``i_frame.norm.shift``
   * - limit pair 1
     -
     - (``freq_lo``, ``freq_hi``)
   * - limit pair 2
     -
     - (``freq_lo``, ``freq_hi``) times 256: bits 23:0 of each word with
       eight zero bits appended, for the Q4.28 integrator.
   * - condition 0
     -
     - ``i_run``
   * - condition 1
     -
     - r36 >= 2^27 (the angle sum reached half a turn)
   * - condition 2
     -
     - r36 < -2^27
   * - condition 3
     -
     - neither condition 1 nor condition 2
   * - condition 4
     -
     - abs(V+) from the slot 2 result >= ``v_min``

Conditions 1 to 3 are registered from the register file, so they follow a
write of r36 after two clocks. Condition 4 is registered when the slot 2
result is taken and holds until the next one. Both reset to 0 (condition 3
to 1). Conditions 5 to 7 and limit pairs 0 and 3 to 15 are zero. The table
uses no engine flag other than f0.

``B_REG`` keeps only 6 fraction bits of a Q12.20 value, so the table uses it
only on r11 and r12, which hold ``w`` scaled by 2^16. Their ``B_REG`` operand
is ``w`` with 22 fraction bits, and the products that use it shift by 22 or,
for ``w/2``, by 23.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Content
     - Format
     - Reset
   * - r0 to r2
     - va, vb, vc normalised
     - Q12.20
     - 0
   * - r3 to r5
     - Normalised minus offset
     - Q12.20
     - 0
   * - r6 to r8
     - va, vb, vc in pu
     - Q12.20
     - 0
   * - r9, r10
     - alpha, beta of the latest sample
     - Q12.20
     - 0
   * - r11, r12
     - ``w`` and ``-w``, scaled by 2^16
     - Q-4.36
     - 0
   * - r13 to r17
     - DSOGI intermediates (input error, drive, partial x2)
     - Q12.20
     - 0
   * - r18
     - Partial x2 of the beta axis (steps 29 to 36), then channel 11
       normalised (from step 54)
     - Q12.20
     - 0
   * - r19 to r22
     - DSOGI states x1a, x2a, x1b, x2b
     - Q12.20
     - 0
   * - r23 to r26
     - v+ alpha, v+ beta, v- alpha, v- beta
     - Q12.20
     - 0
   * - r27 to r30
     - v+d, v+q, v-d, v-q
     - Q12.20
     - 0
   * - r31
     - Phase error, turns
     - Q12.20
     - 0
   * - r32, r33
     - abs(V+), abs(V-)
     - Q12.20
     - 0
   * - r34
     - omega(k), pu
     - Q12.20
     - 0x0010_0000
   * - r35
     - PLL integrator, pu
     - Q4.28
     - 0x1000_0000
   * - r36
     - Angle sum before the wrap, turns
     - Q4.28
     - 0
   * - r37
     - theta(k+1|k), turns
     - Q4.28
     - 0
   * - r38
     - theta(k+1|k), turns
     - Q12.20
     - 0
   * - r39
     - Modulation angle, turns, not wrapped
     - Q12.20
     - 0
   * - r40, r41
     - ``cos_nxt``, ``sin_nxt``
     - Q2.16
     - 0x1_0000, 0
   * - r42, r43
     - ``cos_mod_nxt``, ``sin_mod_nxt``
     - Q2.16
     - 0x1_0000, 0
   * - r44 to r63
     - Unused
     -
     - 0

Flags
-----

The flags are evaluated once per tick, in the write-back clock of the last
step (F+295), from the register file, engine flag f0 and the active bank, and
they are valid with ``o_done``. With ``e`` the phase error r31, ``m`` = r32 and
``c`` = f0 (the frequency clamp of this tick):

* A tick is good when ``abs(e) <= lock_err``, ``c`` is clear and
  ``m >= v_min``.
* A tick is bad when ``abs(e) > los_err``, ``c`` is set or ``m < v_min``.

Two 16-bit counters count consecutive good and consecutive bad ticks. A
counter is cleared in a tick that does not qualify, otherwise it adds one and
stops at 65,535. Then, with the counts that include this tick:

.. list-table::
   :header-rows: 1

   * - Flag
     - Rule
   * - ``locked``
     - The tick is good and the good count is at least ``lock_ticks``.
   * - ``loss_of_sync``
     - Set when the tick is bad and the bad count is at least ``los_ticks``.
       Otherwise cleared when ``locked`` is set in the same update, and held
       when it is not. Set wins over clear.
   * - ``phase_jump``
     - ``abs(e) > pj_lim`` in this tick.
   * - ``freq_clamp``
     - ``c``.

``abs(e)`` is formed on 33 bits and all comparisons are signed. The flags
and both counters reset to 0. ``loss_of_sync`` therefore stays set through a
recovery until the loop has been locked again, and it never clears while
the voltage is below ``v_min``.

Schedule
--------

The engine rounds each product half up at its own shift and saturates the sum
as doc/engine.rst describes. The table below is the complete definition of
the unit's arithmetic. Operand columns use ``rN`` for register N, ``ext N``
for an ``A_EXT`` or ``B_EXT`` input, ``bank N`` for bank word N (all 32 bits
as A, bits 17:0 as B), ``reg rN`` for ``B_REG`` of register N, ``one`` for
``A_ONE`` and ``imm V`` for the immediate. ``frame`` as shift means
``shift_ext``. ``cN = V`` is a predicate on unit condition N (predicate index
8+N) and ``f0 = V`` one on engine flag 0. ``clamp f0`` stores the clamp flag
in f0. Rows with ``nop`` are bubbles.

Registers r34, r35 and r37 hold the state of the previous tick until they are
rewritten. Steps 8, 10, 17 and 20 read r9 and r10 before Clarke rewrites them
at steps 23 and 25, so they read the sample of tick k-1, as the DSOGI
requires. Exactly one of steps 140, 142 and 144 writes r37 in a tick. Step
54 writes r18 again after its last read at step 36, and no later step reads
it.

.. _sync-schedule:

=======  =====  ======  ==========  =====  ====  =====  =========  ========  ===========================
Step     Op     A       B           Shift  Dest  Clamp  Predicate  Flag      Result
=======  =====  ======  ==========  =====  ====  =====  =========  ========  ===========================
0        start  r34     bank 12     6      r11   -      -          -         omega Ts scaled by 2^16 (w)
1        start  ext 0   ext 0       frame  r0    -      -          -         va normalised
2        add    bank 0  imm -65536  16     r3    -      -          -         va minus offset
3        start  r11     imm -65536  16     r12   -      -          -         minus w
4        start  ext 1   ext 0       frame  r1    -      -          -         vb normalised
5        add    bank 2  imm -65536  16     r4    -      -          -         vb minus offset
6        start  ext 2   ext 0       frame  r2    -      -          -         vc normalised
7        add    bank 4  imm -65536  16     r5    -      -          -         vc minus offset
8        start  r9      imm 65536   16     -     -      -          -
9        add    r19     imm -65536  16     r13   -      -          -         alpha(k-1) - x1a
10       start  r10     imm 65536   16     -     -      -          -
11       add    r21     imm -65536  16     r14   -      -          -         beta(k-1) - x1b
12       start  r3      bank 1      14     r6    -      -          -         va, pu
13       start  r4      bank 3      14     r7    -      -          -         vb, pu
14       start  r5      bank 5      14     r8    -      -          -         vc, pu
15       start  r13     bank 10     14     -     -      -          -
16       add    r20     imm -65536  16     -     -      -          -
17       add    r9      reg r12     23     r15   -      -          -         DSOGI drive, alpha
18       start  r14     bank 10     14     -     -      -          -
19       add    r22     imm -65536  16     -     -      -          -
20       add    r10     reg r12     23     r16   -      -          -         DSOGI drive, beta
21       start  r6      imm 87381   17     -     -      -          -
22       add    r7      imm -87381  18     -     -      -          -
23       add    r8      imm -87381  18     r9    -      -          -         alpha(k)
24       start  r7      imm 75674   17     -     -      -          -
25       add    r8      imm -75674  17     r10   -      -          -         beta(k)
26       start  r20     imm 65536   16     -     -      -          -
27       add    r19     reg r11     23     r17   -      -          -         x2a + w/2 x1a(k-1)
28       start  r22     imm 65536   16     -     -      -          -
29       add    r21     reg r11     23     r18   -      -          -         x2b + w/2 x1b(k-1)
30       start  r19     imm 65536   16     -     -      -          -
31       add    r15     reg r11     22     r19   -      -          -         x1a(k)
32       start  r21     imm 65536   16     -     -      -          -
33       add    r16     reg r11     22     r21   -      -          -         x1b(k)
34       start  r17     imm 65536   16     -     -      -          -
35       add    r19     reg r11     23     r20   -      -          -         x2a(k)
36       start  r18     imm 65536   16     -     -      -          -
37       add    r21     reg r11     23     r22   -      -          -         x2b(k)
38       start  r20     imm 32768   16     -     -      -          -
39       add    r21     imm 32768   16     r24   -      -          -         v+ beta
40       start  r21     imm 32768   16     -     -      -          -
41       add    r20     imm -32768  16     r26   -      -          -         v- beta
42       start  r19     imm 32768   16     -     -      -          -
43       add    r22     imm -32768  16     r23   -      -          -         v+ alpha
44       start  r19     imm 32768   16     -     -      -          -
45       add    r22     imm 32768   16     r25   -      -          -         v- alpha
46       start  r23     ext 1       16     -     -      -          -
47       add    r24     ext 2       16     r27   -      -          -         v+d
48       start  r23     ext 3       16     -     -      -          -
49       add    r24     ext 1       16     r28   -      -          -         v+q
50       start  r25     ext 1       16     -     -      -          -
51       add    r26     ext 3       16     r29   -      -          -         v-d
52       start  r25     ext 2       16     -     -      -          -
53       add    r26     ext 1       16     r30   -      -          -         v-q
54       start  ext 10  ext 0       frame  r18   -      -          -         channel 11 normalised
55-126   nop    -       -           -      -     -      -          -         bubble
127      start  ext 4   imm 65536   16     r31   -      c4 = 1     -         phase error, turns
128      start  one     imm 0       16     r31   -      c4 = 0     -         phase error, turns
129      start  ext 3   imm 65536   16     r32   -      -          -         abs(V+)
130      start  r35     imm 65536   24     -     -      -          -
131      add    r31     bank 6      14     -     -      -          -
132      add    r31     bank 7      22     r34   1      -          clamp f0  omega(k), clamped
133      start  r35     imm 65536   16     -     -      -          -
134      add    r31     bank 7      14     r35   2      f0 = 0     -         integrator, Q4.28
135      start  r37     imm 65536   16     -     -      -          -
136      add    r34     bank 11     17     r36   -      -          -         theta sum, Q4.28
137-139  nop    -       -           -      -     -      -          -         bubble
140      start  r36     imm 65536   16     r37   -      c3 = 1     -         theta(k+1|k), Q4.28
141      start  r36     imm 65536   16     -     -      -          -
142      add    one     imm -65536  8      r37   -      c1 = 1     -         theta(k+1|k), Q4.28
143      start  r36     imm 65536   16     -     -      -          -
144      add    one     imm 65536   8      r37   -      c2 = 1     -         theta(k+1|k), Q4.28
145-146  nop    -       -           -      -     -      -          -         bubble
147      start  r37     imm 65536   24     r38   -      -          -         theta(k+1|k), Q12.20
148      start  r37     imm 65536   24     -     -      -          -
149      add    r34     bank 11     25     -     -      -          -
150      add    r34     bank 11     26     r39   -      -          -         modulation angle
151-154  nop    -       -           -      -     -      -          -         bubble
155      start  ext 5   imm 65536   16     r33   -      -          -         abs(V-)
156-262  nop    -       -           -      -     -      -          -         bubble
263      start  ext 6   imm 65536   16     r40   -      -          -         cos_nxt, Q2.16
264      start  ext 7   imm 65536   16     r41   -      -          -         sin_nxt, Q2.16
265-290  nop    -       -           -      -     -      -          -         bubble
291      start  ext 8   imm 65536   16     r42   -      -          -         cos_mod_nxt, Q2.16
292      start  ext 9   imm 65536   16     r43   -      -          -         sin_mod_nxt, Q2.16
=======  =====  ======  ==========  =====  ====  =====  =========  ========  ===========================

The table is the constant ``SYNC_TABLE`` in rtl/pkg/imb_sched_sync.svh, and
the sync test compares the two row by row.

Limits of the bank values
-------------------------

The fixed shifts of the table bound a few bank words:

* ``w_step * freq_hi`` must stay below 2^17 (1.59 pu at the default
  ``w_step``), or r11 saturates.
* ``freq_lo`` and ``freq_hi`` must lie in (-8, 8) pu for limit pair 2.
* ``theta_step`` must stay below 2^17, so f_base Ts below 2^-8 turns (Ts up
  to 78 us at 50 Hz).
* ``lock_err`` should be smaller than ``los_err``.

Reset
-----

A reset of any length, also in mid-tick, abandons the tick. The register file
returns to the reset values above, the engine flags and the accumulator are
cleared, the exports return to their reset values with the same-tick valid
bits clear, and the flags and counters are cleared. A CORDIC result that
arrives after the reset is ignored because the clock count since F restarts
only with the next ``i_start``. The first tick after reset starts the DSOGI
from zero, so v+dq is zero, abs(V+) is below ``v_min`` and the phase error is
held at zero until the DSOGI output has grown.

Default tuning
--------------

The reset bank gives a working PLL on a 50 Hz grid at Ts = 62.5 us. The PI
controller is tuned as a critically damped second-order loop (zeta = 1) with
a natural frequency of 15 Hz, for the plant ``d theta / dt = f_base omega``
in turns: ``kp = 2 zeta omega_n / f_base`` = 3.770 pu per turn and ``ki =
omega_n^2 Ts / f_base`` = 0.011103 pu per turn and tick. The clamp is [0.9,
1.1] pu (45 to 55 Hz), and ``dsogi_k`` = sqrt 2. The feedback of omega into
the DSOGI adds a slow mode, so the loop settles to 1e-4 pu in about 2,000
ticks after lock.

Verification
------------

dv/tests/sync drives the unit with the engine and the CORDIC of the design
and generates the raw words from real-valued three-phase voltages. Every tick
it checks the unit against a floating-point model of the signal chain above
that starts from the unit's own state of the previous tick, and it runs a
free-running copy of the same model for the flag timing. After lock and
settling it compares the exports with the true grid. Channel 11 carries a
sinusoid at 0.9 of full scale that reaches plus and minus full scale in two
of every 50 ticks. The last column gives
the worst result over all runs of ``make test-sync``.

.. list-table::
   :header-rows: 1

   * - Check
     - Tolerance
     - Measured
   * - Calibrated va, vb, vc against the stimulus
     - 2e-5 pu
     - pass
   * - One tick against the model: v+-dq, magnitudes, states, angles
     - 2e-5 pu or turn (phase error scaled by 0.1 / abs(V+) below 0.1 pu)
     - pass
   * - sin and cos against the angle in r38 and r39
     - 2e-5
     - pass
   * - ``o_norm_spare`` against channel 11 normalised with the rounding of
       the engine, in every clock from F+58 to the next F
     - exact
     - pass
   * - Lock, balanced 1.0 pu at 50 Hz, initial angle 1 rad
     - 1,200 ticks
     - 959 ticks
   * - Lock, initial angle 3 rad
     - 2,500 ticks
     - 2,204 ticks
   * - Lock, random grid (below)
     - 4,000 ticks
     - 1,567 ticks
   * - Lock, phase-jump and loss-of-sync ticks against the free-running model
     - 5 ticks
     - within 1 tick
   * - v+dq, v-dq, abs(V+), abs(V-) against the grid, once settled
     - 1e-3 pu
     - 4.4e-5 pu
   * - omega against the grid frequency, per tick and mean
     - 5e-5 pu, 1e-5 pu
     - 2.1e-5 pu, 7.4e-6 pu
   * - theta(k+1|k) against the grid angle
     - 2e-5 turn
     - 6.4e-6 turn
   * - Phase jump of 30 degrees with a sag to 0.6 pu flagged
     - 120 ticks
     - 88 ticks

The cases are: the first ticks after reset and a reset in mid-tick, a
balanced grid from two initial angles, an unbalanced grid (V+ 0.8 pu, V- 0.3
pu) with offsets, unequal gains and OSR 100, 48 Hz with V- 0.2 pu followed by
a step to 52 Hz, a phase jump, loss of sync by voltage collapse and by a
frequency of 57.5 Hz outside the clamp, and two grids drawn from the seed
(V+ 0.5 to 1.2 pu, V- up to 0.3 pu, 47.5 to 52.5 Hz, any initial angle,
offsets up to 0.02 and gains within 2 %). The lock bound of the random case
covers the worst case of the float model at the frequency limits and an
initial angle near half a turn, 3,615 ticks. The test also checks that the
schedule table above and the bank table of doc/regs_sync.rst match the
package. It does not cover a change of the bank in mid-run.

The control datapath test (dv/tests/ctrl_random) runs the unit with imb_cc,
imb_mod and the CORDIC on random frames and compares every register and flag
with the bit-exact model of this specification.
