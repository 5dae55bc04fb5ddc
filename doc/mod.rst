Modulator
=========

imb_mod turns the voltage references of imb_cc into the compare values and
levels of the three NPC legs. It calibrates the two half-link voltages Vp and
Vn, forms their reciprocals on the shared CORDIC, and runs the inverse Park of
both sequences with the damping term, a vector limit against the linear
range of the whole link, the inverse Clarke, the min-max zero sequence, a
neutral-point offset and a clamp that keeps every phase inside its own
half-link. Every step runs on the unit's own engine (see the engine
specification) on every tick, and conditions act only through predicated
write-back. The unit adds a little side logic: the CORDIC requests, a min-max
selector, the limit pairs, the conditions, the shadow request and the limit
scale that goes back to imb_cc.

All voltages are per unit of the nominal peak phase voltage in Q12.20. A
phase voltage is measured from the neutral point, so phase x can reach Vp
with its leg in P and -Vn with its leg in N.

Tick timing
-----------

The schedule has 258 steps, and step k is read in clock F+1+k. The shadow
request is raised in clock F+260, the write-back clock of step 257, and
``o_done`` follows in clock F+261. The requirement of 480 clocks from F to
the shadow load therefore keeps 220 clocks in hand, and elaboration stops if a
change to the table moves the shadow request past F+330.

.. list-table::
   :header-rows: 1

   * - Clock after F
     - Event
   * - 1 to 10
     - Vp and Vn calibrated, Vp - Vn, the vector limit and the two neutral-point offsets formed
   * - 10 and 38
     - CORDIC requests for the reciprocals of Vp and Vn
   * - 114 to 142
     - inverse Park of both sequences and the damping term
   * - 156 and 184
     - CORDIC vectoring of the reference, then rotation of the limit to its angle
   * - 210 to 257
     - limited vector, inverse Clarke, zero sequence, duties and compare values
   * - 260
     - shadow request and compare saturation
   * - 261
     - ``o_done``
   * - 292
     - CORDIC request for the limit scale
   * - 318
     - limit scale and flags written to the next copy for imb_cc

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock and synchronous active-low reset
   * - ``i_start``
     - in
     - logic
     - frame strobe F
   * - ``i_frame``
     - in
     - ``frame_t``
     - raw words of Vp, Vn and the converter currents, and the normalisation
   * - ``i_run``
     - in
     - logic
     - run state, latched at F as condition 0
   * - ``i_t_half``
     - in
     - ``cnt_t``
     - half period of the carrier, latched at F
   * - ``i_coef``
     - in
     - ``mod_coef_t``
     - active coefficient bank
   * - ``i_sync_exp``
     - in
     - ``sync_exp_t``
     - ``sin_mod_cur``, ``cos_mod_cur`` and their valid bit
   * - ``i_cc_exp``
     - in
     - ``cc_exp_t``
     - voltage references of both sequences, damping term and valid bits
   * - ``o_cordic_req``, ``o_cordic_mode``, ``o_cordic_x``, ``o_cordic_y``, ``o_cordic_z``
     - out
     - CORDIC request
     - raised in the unit's own slots
   * - ``i_cordic_valid``, ``i_cordic_owner``, ``i_cordic_x``, ``i_cordic_y``, ``i_cordic_z``
     - in
     - CORDIC result
     - outputs of imb_cordic, held until its next result
   * - ``o_exp``
     - out
     - ``mod_exp_t``
     - limit scale and limit flags for imb_cc, tick-crossing
   * - ``o_shadow_req``, ``o_shadow``
     - out
     - logic, ``shadow_t``
     - compare set, valid in the clock of the request
   * - ``o_cmp_sat``
     - out
     - logic
     - asserted with the request when a compare value saturated
   * - ``o_norm``
     - out
     - ``q_t [1:0]``
     - normalised Vp (0) and Vn (1) for the auto offset
   * - ``o_done``
     - out
     - logic
     - engine done

Engine inputs
-------------

The unit feeds its engine with ``N_A_EXT`` = 16, ``N_B_EXT`` = 8 and
``N_COEF`` = 6, the frame shift as ``i_shift_ext``, and a reset value of zero
for every register. Raw words are sign-extended to 32 bits.

.. list-table::
   :header-rows: 1

   * - Operand
     - Index
     - Value
   * - ``RAW_VP``, ``RAW_VN``
     - A 0, 1
     - raw words of channels 9 and 10
   * - ``CORDIC_X``, ``CORDIC_Y``, ``CORDIC_Z``
     - A 2, 3, 4
     - ``i_cordic_x``, ``i_cordic_y``, ``i_cordic_z``
   * - ``VREF_PD``, ``VREF_PQ``, ``VREF_ND``, ``VREF_NQ``
     - A 5 to 8
     - references from imb_cc
   * - ``DAMP_ALPHA``, ``DAMP_BETA``
     - A 9, 10
     - damping term from imb_cc
   * - ``MAX``, ``MIN``
     - A 11, 12
     - largest and smallest of r13, r16 and r17 (signed)
   * - ``RAW_ICA``, ``RAW_ICB``, ``RAW_ICC``
     - A 13 to 15
     - raw words of channels 6 to 8
   * - ``MANT``
     - B 0
     - normalisation mantissa of the frame
   * - ``COS``, ``SIN``, ``SIN_NEG``
     - B 1, 2, 3
     - ``cos_mod_cur``, ``sin_mod_cur`` and its negation
   * - ``T_HALF``
     - B 4
     - latched half period, zero-extended
   * - ``SIGN_A``, ``SIGN_B``, ``SIGN_C``
     - B 5, 6, 7
     - +1 when r21, r22 or r23 is negative, otherwise -1

.. list-table::
   :header-rows: 1

   * - Limit pair
     - Low
     - High
   * - 1 ``POS``
     - 0
     - 0x7FFF_FFFF
   * - 2 ``VEC``
     - 0
     - r6 (``VLIM``)
   * - 3 ``ZERO``
     - r20 (``Z_LO``)
     - r19 (``Z_HI``)
   * - 4 ``CMP``
     - 0
     - latched half period

Pairs 5 to 15 are zero. The conditions are ``run`` (0) and the sign bits of
r27, r28 and r29 (1 to 3). Conditions 4 to 7 are zero. Because the limit
pairs and conditions come straight from the register file, a step sees the
value that a step at least one earlier wrote.

.. list-table::
   :header-rows: 1

   * - Flag
     - Name
     - Written by
   * - 0
     - ``VLIM``
     - clamp of the magnitude at step 184, which writes no register
   * - 1
     - ``SENS_NEG``
     - sign of the sensitivity at step 234
   * - 2
     - ``ZERO``
     - clamp of the zero sequence at step 239
   * - 3, 4, 5
     - ``SAT_A``, ``SAT_B``, ``SAT_C``
     - clamps of the compare values at steps 254 to 256

In the schedule, predicate ``VLIM`` writes when flag 0 is set,
``SENS_NEG`` when flag 1 is set and ``SENS_POS`` when it is clear.
``UPPER_x`` writes when the phase voltage of x (r27 to r29) is zero or
positive and ``LOWER_x`` when it is negative.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Name
     - Content
   * - r0, r1
     - ``NORM_VP``, ``NORM_VN``
     - normalised raw words, also on ``o_norm``
   * - r2, r3
     - ``VP``, ``VN``
     - calibrated half-link voltages
   * - r4, r5
     - ``VDIFF``, ``VDIFF_NEG``
     - Vp - Vn and Vn - Vp
   * - r6
     - ``VLIM``
     - K_LIM (Vp + Vn), at least 0
   * - r7, r8
     - ``NP_POS``, ``NP_NEG``
     - K_NP (Vp - Vn) and K_NP (Vn - Vp)
   * - r9, r10
     - ``RECIP_P``, ``RECIP_N``
     - (2 - 2^-13) / Vp and -(2 - 2^-13) / Vn in Q3.28, saturated to 32 bits
   * - r11, r12
     - ``VALPHA_POS``, ``VBETA_POS``
     - positive-sequence alpha and beta
   * - r13, r14
     - ``VALPHA``, ``VBETA``
     - reference vector, replaced by the limited vector when flag 0 is set; r13 is also phase a
   * - r15
     - ``MAG``
     - magnitude of the reference, not clamped
   * - r16, r17
     - ``VB``, ``VC``
     - phases b and c of the inverse Clarke
   * - r18
     - ``V0_MM``
     - min-max zero sequence
   * - r19, r20
     - ``Z_HI``, ``Z_LO``
     - Vp - max and -Vn - min
   * - r21 to r23
     - ``LEVEL_A`` to ``LEVEL_C``
     - phases with the min-max zero sequence
   * - r24
     - ``NP_SENS``
     - neutral-point current sensitivity in raw-word units
   * - r25
     - ``NP``
     - selected neutral-point offset
   * - r26
     - ``V0``
     - clamped total zero sequence
   * - r27 to r29
     - ``PHASE_A`` to ``PHASE_C``
     - phase voltages applied
   * - r30 to r32
     - ``DUTY_A`` to ``DUTY_C``
     - duty of the active half-link
   * - r33 to r35
     - ``CMP_A`` to ``CMP_C``
     - compare values in clocks

The register file has 36 entries (``MOD_N_REGS``), one more than the highest
register of the schedule, so the logged ``u_mod.u_eng.o_reg`` holds r0 to
r35.

Schedule
--------

Steps missing from the table are bubbles. ``Acc`` tells whether the step
starts the accumulator or adds to it, ``ext`` names an engine input from the
tables above, ``bank`` a word of the coefficient bank and ``reg`` a
``B_REG`` operand. An immediate is the 18-bit B operand.

====  =====  ==============  ===============  =====  ==============  =====  =========  =====
Step  Acc    A               B                Shift  Destination     Clamp  Predicate  Flag
====  =====  ==============  ===============  =====  ==============  =====  =========  =====
0     start  ext RAW_VP      ext MANT         frame  r0 NORM_VP
1     add    bank OFS_VP     -65536           16     r2 VP
2     start  ext RAW_VN      ext MANT         frame  r1 NORM_VN
3     add    bank OFS_VN     -65536           16     r3 VN
4     start  r2 VP           bank GAIN_VP     14     r2 VP
6     start  r3 VN           bank GAIN_VN     14     r3 VN
7     start  r2 VP           65536            16
9     add    r3 VN           -65536           16     r4 VDIFF
10    start  r3 VN           65536            16
11    add    r2 VP           -65536           16     r5 VDIFF_NEG
12    start  r2 VP           bank K_LIM       17
13    add    r3 VN           bank K_LIM       17     r6 VLIM         POS
14    start  r4 VDIFF        bank K_NP        14     r7 NP_POS
15    start  r5 VDIFF_NEG    bank K_NP        14     r8 NP_NEG
40    start  ext CORDIC_Z    256              0      r9 RECIP_P
68    start  ext CORDIC_Z    256              0      r10 RECIP_N
113   start  ext VREF_PD     ext COS          16
114   add    ext VREF_PQ     ext SIN_NEG      16     r11 VALPHA_POS
115   start  ext VREF_PD     ext SIN          16
116   add    ext VREF_PQ     ext COS          16     r12 VBETA_POS
134   start  r11 VALPHA_POS  65536            16
135   add    ext VREF_ND     ext COS          16
136   add    ext VREF_NQ     ext SIN          16
137   add    ext DAMP_ALPHA  65536            16     r13 VALPHA
138   start  r12 VBETA_POS   65536            16
139   add    ext VREF_ND     ext SIN_NEG      16
140   add    ext VREF_NQ     ext COS          16
141   add    ext DAMP_BETA   65536            16     r14 VBETA
184   start  ext CORDIC_X    65536            16                     VEC               VLIM
185   start  ext CORDIC_X    65536            16     r15 MAG
209   start  ext CORDIC_X    65536            16     r13 VALPHA             VLIM
210   start  ext CORDIC_Y    65536            16     r14 VBETA              VLIM
212   start  r13 VALPHA      -65536           17
213   add    r14 VBETA       113512           17     r16 VB
214   start  r13 VALPHA      -65536           17
215   add    r14 VBETA       -113512          17     r17 VC
218   start  ext MAX         -65536           17
219   add    ext MIN         -65536           17     r18 V0_MM
220   start  r2 VP           65536            16
221   add    ext MAX         -65536           16     r19 Z_HI
222   start  r3 VN           -65536           16
223   add    ext MIN         -65536           16     r20 Z_LO
224   start  r13 VALPHA      65536            16
225   add    r18 V0_MM       65536            16     r21 LEVEL_A
226   start  r16 VB          65536            16
227   add    r18 V0_MM       65536            16     r22 LEVEL_B
228   start  r17 VC          65536            16
229   add    r18 V0_MM       65536            16     r23 LEVEL_C
232   start  ext RAW_ICA     ext SIGN_A       0
233   add    ext RAW_ICB     ext SIGN_B       0
234   add    ext RAW_ICC     ext SIGN_C       0      r24 NP_SENS                       SENS
235   start  r7 NP_POS       65536            16     r25 NP                 SENS_NEG
236   start  r8 NP_NEG       65536            16     r25 NP                 SENS_POS
237   start  r18 V0_MM       65536            16
239   add    r25 NP          65536            16     r26 V0          ZERO              ZERO
242   start  r13 VALPHA      65536            16
243   add    r26 V0          65536            16     r27 PHASE_A
244   start  r16 VB          65536            16
245   add    r26 V0          65536            16     r28 PHASE_B
246   start  r17 VC          65536            16
247   add    r26 V0          65536            16     r29 PHASE_C
248   start  r27 PHASE_A     reg r9 RECIP_P   15     r30 DUTY_A             UPPER_A
249   start  r27 PHASE_A     reg r10 RECIP_N  15     r30 DUTY_A             LOWER_A
250   start  r28 PHASE_B     reg r9 RECIP_P   15     r31 DUTY_B             UPPER_B
251   start  r28 PHASE_B     reg r10 RECIP_N  15     r31 DUTY_B             LOWER_B
252   start  r29 PHASE_C     reg r9 RECIP_P   15     r32 DUTY_C             UPPER_C
253   start  r29 PHASE_C     reg r10 RECIP_N  15     r32 DUTY_C             LOWER_C
254   start  r30 DUTY_A      ext T_HALF       20     r33 CMP_A       CMP               SAT_A
255   start  r31 DUTY_B      ext T_HALF       20     r34 CMP_B       CMP               SAT_B
256   start  r32 DUTY_C      ext T_HALF       20     r35 CMP_C       CMP               SAT_C
====  =====  ==============  ===============  =====  ==============  =====  =========  =====

The calibration, the three sums and the inverse Clarke are the usual
equations, with ``va`` equal to alpha (amplitude-invariant Clarke). The
negative sequence rotates with -theta, so its alpha is
``vnd cos + vnq sin`` and its beta is ``-vnd sin + vnq cos``.

Side logic
----------

CORDIC requests
~~~~~~~~~~~~~~~

The unit raises ``o_cordic_req`` for one clock at each of its slots in
``CORDIC_SLOTS`` and counts clocks from F for it, with F+1 as clock 1. With
the current table the requests are:

.. list-table::
   :header-rows: 1

   * - Clock
     - Mode
     - x
     - y
     - z
     - Result read by
   * - F+10
     - ``CORDIC_LIN``
     - r2
     - 0x001F_FF80 (2 - 2^-13)
     - 0
     - step 40
   * - F+38
     - ``CORDIC_LIN``
     - r3
     - 0xFFE0_0080
     - 0
     - step 68
   * - F+156
     - ``CORDIC_VEC``
     - r13
     - r14
     - 0
     - step 184 and the next request
   * - F+184
     - ``CORDIC_ROT``
     - r6
     - 0
     - ``i_cordic_z``
     - steps 209 and 210
   * - F+292
     - ``CORDIC_LIN``
     - r15
     - r6
     - 0
     - side logic at F+318 (limit scale)

The scale slot is the last row of ``CORDIC_SLOTS``, after the two rotations
of imb_sync, and its result is taken in its valid clock. Every other result
is read while the CORDIC still holds it, that is after its valid clock and
before the next slot's result. Elaboration stops when a slot row moves so
that this no longer holds, when a request would read a register before its
write, when the scale request comes before the shadow request, when the cc exports (``CC_STEP_EXPORT_VREF_P``,
``CC_STEP_EXPORT_VREF_N``, ``CC_STEP_EXPORT_DAMP``) move to less than three
steps before their reads, or when a step outside the named ``MOD_STEP_``
steps reads a CORDIC result or a cc export.

The dividend 2 - 2^-13 instead of 2 places a phase at exactly its half-link
at 1 - 2^-14 of the carrier. The rounding of the reciprocal and of ``B_REG``
then can never carry a compare value above T_HALF, so the backstop flag
reports only a real saturation, for half-links of up to 2 pu.

Vector limit
~~~~~~~~~~~~

Step 184 clamps the CORDIC magnitude to ``VLIM`` and sets flag 0 when the
magnitude exceeds it, and step 185 keeps the magnitude itself in r15. The
CORDIC rotates (``VLIM``, 0) to the angle of the reference, and steps 209
and 210 write that vector over r13 and r14 only when flag 0 is set. The angle is kept and the vector is otherwise unchanged. With
the reset value of ``K_LIM`` the limit is just below (Vp + Vn) / sqrt(3), the
linear range of min-max modulation of the whole link.

Zero sequence and neutral point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The min-max zero sequence is ``-(max + min) / 2`` over the three phases, and
r21 to r23 hold each phase with it. A phase is in its upper half-wave when
that sum is zero or positive. The sensitivity is

``S = sum over x of (upper_x ? -raw_x : +raw_x)``

over the raw words of the converter currents (channels 6 to 8), which are
taken as positive out of the leg. S is the sign of the change of the
neutral-point current for a positive zero sequence. The offset is
``K_NP (Vp - Vn)`` when S is negative and ``K_NP (Vn - Vp)`` otherwise, so it
drives Vp - Vn towards zero. A negative ``K_NP`` reverses the action for a
converter whose current channels are wired with the other sign.

The total zero sequence (r18 + r25) is clamped to ``[Z_LO, Z_HI]``, which is
``[-Vn - min, Vp - max]``. When the range is empty, which only a ``K_LIM``
above 1/sqrt(3) can cause, the engine rule gives ``Z_HI`` when the sum is
above it and ``Z_LO`` otherwise.

Compare values
~~~~~~~~~~~~~~

A phase that is zero or positive is divided by Vp (step 248, 250 or 252)
and a negative phase by Vn with the sign removed (step 249, 251 or 253). The
duty is multiplied by T_HALF and rounded to clocks, and the clamp to
``[0, T_HALF]`` sets the flag of that phase when it saturates. The shadow set
of the request is:

* ``cmp[p]`` = bits 15:0 of r33, r34 or r35 (phase a, b, c),
* ``upper[p]`` set when r27, r28 or r29 is zero or positive.

``o_cmp_sat`` is asserted in the clock of ``o_shadow_req`` when flag 3, 4 or
5 is set. imb_regs keeps it as the sticky ``cmp_sat`` status bit.

Limit fed back to imb_cc
------------------------

imb_cc runs its anti-windup against the voltage that was applied, so the unit
tells it how the reference of the previous tick was changed. The vector limit
scales the whole reference vector (both sequences and the damping term) by
``VLIM / MAG`` and keeps its angle, so every dq axis of imb_cc was applied at
that fraction of its request. The unit forms the fraction on the CORDIC in
the slot at F+292, after the shadow request, as ``r6 / r15`` by linear
vectoring. The request is raised on every tick, whether or not the limit
acted, and the result is used only when flag 0 is set.

``o_exp`` carries the current copy of the following fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Type
     - Next copy, written at F+318 of tick k
     - Reset
   * - ``scale_cur``
     - ``coef_t``, Q2.16
     - ``floor((z + 8) / 16)`` of the CORDIC quotient z when flag 0 is set,
       otherwise 65536 (1.0)
     - 65536
   * - ``limit_cur``
     - logic
     - flag 0 or any of flags 3 to 5
     - 0
   * - ``sat_cur``
     - logic
     - any of flags 3 to 5 (compare backstop)
     - 0
   * - ``limit_cur_valid``
     - logic
     - set when the next copy was written in tick k
     - 1

Because ``MAG`` exceeds ``VLIM`` whenever flag 0 is set and ``VLIM`` is at
least 0, the quotient lies in [0, 1) and ``scale_cur`` in [0, 65536]. The
next copy moves to the current copy at F of tick k+1, so imb_cc reads the
scale of tick k during the whole of tick k+1. After reset the current copy is
the open limit (scale 1.0, both flags clear) and valid, and the next copy
counts as written, so the first tick reads a valid open limit. If a frame
strobe comes before F+318 of the tick, ``limit_cur_valid`` is clear for the
following tick and an assertion fails. T_HALF is at least 512 clocks, so this
does not happen in operation.

The compare backstop (flags 3 to 5) counts as a limit in ``limit_cur`` and is
also reported alone in ``sat_cur``, because the voltage it removes is not a
known scale of the vector. The clamp of the zero sequence never counts: it
moves all three phases together, so the line voltages are still exactly the
ones requested, and reporting it would stop the integrators of imb_cc for
nothing. For example, with Vp = 1.05, Vn = 0.95, a 1.0 pu vector (inside the
limit of 1.155) and ``K_NP`` = 3.5, the offset of 0.35 pu is clamped on every
tick while the scale stays at 1.0 and both flags stay clear.

Cross-unit reads
----------------

.. list-table::
   :header-rows: 1

   * - Input
     - Read at steps
     - Written by
   * - ``vref_pd``, ``vref_pq``
     - 113 to 116
     - imb_cc, ``CC_STEP_EXPORT_VREF_P`` (85)
   * - ``vref_nd``, ``vref_nq``
     - 135, 136, 139, 140
     - imb_cc, ``CC_STEP_EXPORT_VREF_N`` (111)
   * - ``damp_alpha``, ``damp_beta``
     - 137, 141
     - imb_cc, ``CC_STEP_EXPORT_DAMP`` (39)
   * - ``sin_mod_cur``, ``cos_mod_cur``
     - 113 to 140
     - imb_sync, in the previous tick

An assertion checks the valid bit of each of these inputs in the read clock
of every step that uses it, and another checks that every CORDIC result the
unit reads belongs to it.

Reset
-----

Reset clears the register file, the flags and the accumulator, the latched
run state and half period, and the clock count, which then stays idle until
the next F. A reset in the middle of a tick abandons it with no shadow
request.

Verification
------------

The unit test (``make test-mod``) drives imb_mod and imb_cordic with 76
directed vectors, once from reset and once more with a reset in the middle of
a tick before every seventh vector and a frame strobe in the first clock
after it. It compares the compare values, levels and flags with a
floating-point model of the equations above. It allows 2 clocks of compare
difference and checks that the line voltages applied by the compare values
match the limited reference within 2.5 clocks of the larger half-link, and
that the limit scale fed back to imb_cc is within 4 LSBs (Q2.16) of the
float ratio of the limit to the magnitude, with the backstop flag equal to
the compare saturation. The vectors cover the sector boundaries every 30
degrees on a balanced link, overmodulation on a sagging and unbalanced link
(Vp = 0.80, Vn = 0.70) with the vector limit and no compare saturation, the
zero-sequence clamp case above, both sequences with damping, and a ``K_LIM``
of 0.75 that leaves the carrier as the backstop.
