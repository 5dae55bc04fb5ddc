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
selector, the limit pairs, the conditions, the shadow request, the
shift-subtract root and divide of the vector limit (``imb_mod_limit``), and
the applied limit that goes back to imb_cc.

The vector limit moves a positive-sequence request that lies outside its
share of the linear range towards the anchor of imb_cc, the steady-state
converter voltage of the current reference in use. The limited vector is
then the point where the segment from the anchor to the request crosses the
share, so the limit and the feasible-reference cut of imb_cc work on one
operating point.

All voltages are per unit of the nominal peak phase voltage in Q12.20. A
phase voltage is measured from the neutral point, so phase x can reach Vp
with its leg in P and -Vn with its leg in N.

Tick timing
-----------

The schedule has 401 steps, and step k is read in clock F+1+k. The shadow
request is raised in clock F+397, the write-back clock of step 394. Steps 395
to 400 only finish the differences that go back to imb_cc, and ``o_done``
follows in clock F+404. The shadow load comes one clock after the request,
at F+398. The requirements allow 480 clocks and the specification keeps a
margin of 5 % on them, so the shadow load must come by F+456, which leaves
58 clocks. Elaboration stops if a change to the table moves the shadow
request past F+455. The latency is set by the chain of the vector limit
(anchor magnitude, scale, segment root and quotient) and by the CORDIC slot
of imb_sync at F+264, which holds the CORDIC until the total vector can be
measured at F+292.

.. list-table::
   :header-rows: 1

   * - Clock after F
     - Event
   * - 1 to 10
     - Vp and Vn calibrated, Vp - Vn, the vector limit and the two neutral-point offsets formed
   * - 10 and 38
     - CORDIC requests for the reciprocals of Vp and Vn
   * - 156
     - CORDIC vectoring of the negative-sequence base vector
   * - 166 to 170
     - anchor of imb_cc read and squared
   * - 173
     - root of the squared anchor, 26 clocks
   * - 182 to 189
     - VLIM+ and the two shares
   * - 200
     - divide of VLIM+ by the anchor magnitude, 16 clocks
   * - 200 to 212
     - the constant term c of the segment
   * - 216 to 231
     - segment, its squared length, b and the discriminant
   * - 231
     - root of the discriminant, 26 clocks
   * - 262
     - divide for the point on the segment, 16 clocks
   * - 279 to 293
     - limited positive vector, differences for imb_cc, total vector
   * - 292 and 320
     - CORDIC vectoring of the total, then rotation of VLIM to its angle
   * - 318 to 396
     - radial backstop, inverse Clarke, zero sequence, duties and compare values
   * - 397
     - shadow request and compare saturation
   * - 404
     - ``o_done``, applied limit and flags written to the next copy for imb_cc

The anchor is read in clocks F+166 and F+167 only. An anchor that imb_cc
makes valid later than F+166 needs steps 165 to 292, and every step and slot
after them, moved by the same number of clocks, and the shadow load moves
with them. The latency limit above is reached with the anchor read at
F+224.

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
     - voltage references of both sequences, negative-sequence base vector, damping term, anchor and valid bits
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
     - applied limit for imb_cc, tick-crossing, and the shares of VLIM (see `Shares of the linear range`_)
   * - ``o_vlim``, ``o_vlim_valid``
     - out
     - ``q_t``, logic
     - the linear range VLIM of this tick (r6) for the cut of imb_cc, valid
       from the clock after step 13 writes it until the next F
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

The unit feeds its engine with ``N_A_EXT`` = 20, ``N_B_EXT`` = 11 and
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
   * - ``DAMP_BOUND``
     - A 16
     - bound of the damping magnitude (see `Vector limit`_)
   * - ``ANCHOR_D``, ``ANCHOR_Q``
     - A 17, 18
     - ``anchor_d`` and ``anchor_q`` from imb_cc
   * - ``RESULT``
     - A 19
     - result of the helper, a root in Q12.20 or a quotient of at most 65536, zero-extended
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
   * - ``QUOT``
     - B 8
     - bits 17:0 of ``RESULT``, the quotient in Q1.16
   * - ``QUOT_LESS_ONE``
     - B 9
     - bits 17:0 of ``RESULT`` minus 65536, in 18 bits
   * - ``SIGN_NB``
     - B 10
     - -1 when r24 is negative, otherwise +1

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
   * - 5 ``UNIT``
     - 0x0010_0000 (1.0)
     - 0x7FFF_FFFF

Pairs 6 to 15 are zero. The conditions are ``run`` (0) and the sign bits of
r27, r28 and r29 (1 to 3). Conditions 4 to 7 are zero. Because the limit
pairs and conditions come straight from the register file, a step sees the
value that a step at least one earlier wrote.

.. list-table::
   :header-rows: 1

   * - Flag
     - Name
     - Written by
   * - 0
     - ``BACKSTOP``
     - clamp of the total magnitude at step 317, which writes no register
   * - 1
     - ``SENS_NEG``
     - sign of the sensitivity at step 371
   * - 2
     - ``ZERO``
     - clamp of the zero sequence at step 376
   * - 3, 4, 5
     - ``SAT_A``, ``SAT_B``, ``SAT_C``
     - clamps of the compare values at steps 391 to 393
   * - 6
     - ``LIMIT``
     - quotient of the segment below 1.0 at step 282, which writes no register
   * - 7
     - ``SCALED``
     - quotient of the anchor scale below 1.0 at step 225, which writes no register

In the schedule, predicate ``BACKSTOP`` writes when flag 0 is set,
``SENS_NEG`` when flag 1 is set and ``SENS_POS`` when it is clear.
``UPPER_x`` writes when the phase voltage of x (r27 to r29) is zero or
positive and ``LOWER_x`` when it is negative.

Registers
---------

The scratch values of the limit live in registers that the tail of the
schedule writes later in the tick, so a register can carry several names.
The last name is the value left at the end of the tick. Values marked Q3.28
carry 28 fractional bits and saturate at 8 pu, so that ``B_REG`` reads them
in Q3.14.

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
     - ``VDIFF``, ``VDIFF_NEG``, then ``DV_D``, ``DV_Q``
     - Vp - Vn and Vn - Vp, then the applied minus the requested positive d and q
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
     - ``ALPHA_REST``, ``BETA_REST``, then ``DELTA_ALPHA``, ``DELTA_BETA``
     - negative sequence and damping term, then the rotated VLIM minus the total
   * - r13, r14
     - ``VALPHA``, ``VBETA``
     - total vector, replaced by the radial backstop when flag 0 is set; r13 is also phase a
   * - r15
     - ``VLIM_POS``
     - VLIM+, the share of the positive sequence, at least 0
   * - r16, r17
     - ``ANCHOR_D``, ``ANCHOR_Q``, then ``VB``, ``VC``
     - -256 v_a, then -256 s v_a (both Q3.28), then phases b and c
   * - r18
     - ``RAD``, ``DISC``, then ``V0_MM``
     - ``|v_a|^2`` (Q12.20), then the discriminant (Q8.24), then the min-max zero sequence
   * - r19
     - ``VLIM_FINE``, ``ALPHA_TOT``, then ``Z_HI``
     - 256 VLIM+ (Q3.28), then the total alpha before the backstop, then Vp - max
   * - r20
     - ``DIFF``, ``C``, ``BETA_TOT``, then ``Z_LO``
     - VLIM+ - ``|v_a|`` and c (both Q3.28), then the total beta before the backstop, then -Vn - min
   * - r21, r22
     - ``SEG_D``, ``SEG_Q``, then ``LEVEL_A``, ``LEVEL_B``, then ``DUTY_A``, ``DUTY_B``
     - segment from the scaled anchor to the request (Q3.28), then phases a and b with the min-max zero sequence, then their duties
   * - r23
     - ``SUM``, ``SEG_SQ``, then ``LEVEL_C``, then ``DUTY_C``
     - VLIM+ + ``|v_a|`` (Q3.28), then ``|d|^2`` (Q10.22), then phase c with the min-max zero sequence, then its duty
   * - r24
     - ``NB``, then ``NP_SENS``, then ``CMP_A``
     - -b (Q3.28), then the neutral-point current sensitivity in raw-word units, then the compare value of phase a
   * - r25
     - ``MAG_A``, ``W``, then ``NP``, then ``CMP_B``
     - ``|v_a|`` (Q3.28), then the root of the discriminant plus ``|b|`` (Q10.22), then the selected neutral-point offset, then the compare value of phase b
   * - r26
     - ``D_LIM``, then ``V0``, then ``CMP_C``
     - limited positive d, then the clamped total zero sequence, then the compare value of phase c
   * - r27
     - ``Q_LIM``, then ``PHASE_A``
     - limited positive q, then phase a applied
   * - r28, r29
     - ``PHASE_B``, ``PHASE_C``
     - phases b and c applied
   * - r30
     - ``VN_SHARE``
     - ``|vbase_n|``, the negative-sequence share, held to the same step of the next tick
   * - r31
     - ``DAMP_SHARE``
     - ``DAMP_BOUND``, the damping share, held to the same step of the next tick

The register file has 32 entries (``MOD_N_REGS``), one more than the highest
register of the schedule, so the logged ``u_mod.u_eng.o_reg`` holds r0 to
r31.

Schedule
--------

Steps missing from the table are bubbles. ``Acc`` tells whether the step
starts the accumulator or adds to it, ``ext`` names an engine input from the
tables above, ``bank`` a word of the coefficient bank and ``reg`` a
``B_REG`` operand. An immediate is the 18-bit B operand.

====  =====  ===============  =================  =====  ===============  =====  =========  ========
Step  Acc    A                B                  Shift  Destination      Clamp  Predicate  Flag
====  =====  ===============  =================  =====  ===============  =====  =========  ========
0     start  ext RAW_VP       ext MANT           frame  r0 NORM_VP
1     add    bank OFS_VP      -65536             16     r2 VP
2     start  ext RAW_VN       ext MANT           frame  r1 NORM_VN
3     add    bank OFS_VN      -65536             16     r3 VN
4     start  r2 VP            bank GAIN_VP       14     r2 VP
6     start  r3 VN            bank GAIN_VN       14     r3 VN
7     start  r2 VP            65536              16
9     add    r3 VN            -65536             16     r4 VDIFF
10    start  r3 VN            65536              16
11    add    r2 VP            -65536             16     r5 VDIFF_NEG
12    start  r2 VP            bank K_LIM         17
13    add    r3 VN            bank K_LIM         17     r6 VLIM          POS
14    start  r4 VDIFF         bank K_NP          14     r7 NP_POS
15    start  r5 VDIFF_NEG     bank K_NP          14     r8 NP_NEG
40    start  ext CORDIC_Z     256                0      r9 RECIP_P
68    start  ext CORDIC_Z     256                0      r10 RECIP_N
165   start  ext ANCHOR_D     -65536             8      r16 ANCHOR_D
166   start  ext ANCHOR_Q     -65536             8      r17 ANCHOR_Q
168   start  r16 ANCHOR_D     reg r16 ANCHOR_D   22
169   add    r17 ANCHOR_Q     reg r17 ANCHOR_Q   22     r18 RAD
181   start  ext CORDIC_X     -65536             16
182   add    ext DAMP_BOUND   -65536             16
183   add    r6 VLIM          65536              16     r15 VLIM_POS     POS
184   start  ext CORDIC_X     65536              16     r30 VN_SHARE
185   start  ext DAMP_BOUND   65536              16     r31 DAMP_SHARE
186   start  r15 VLIM_POS     65536              8      r19 VLIM_FINE
191   start  ext VREF_ND      ext COS            16
192   add    ext VREF_NQ      ext SIN            16
193   add    ext DAMP_ALPHA   65536              16     r11 ALPHA_REST
194   start  ext VREF_ND      ext SIN_NEG        16
195   add    ext VREF_NQ      ext COS            16
196   add    ext DAMP_BETA    65536              16     r12 BETA_REST
199   start  ext RESULT       65536              8      r25 MAG_A
202   start  r19 VLIM_FINE    65536              16
203   add    r25 MAG_A        -65536             16     r20 DIFF
204   start  r19 VLIM_FINE    65536              16
205   add    r25 MAG_A        65536              16     r23 SUM
208   start  r20 DIFF         reg r23 SUM        14     r20 C            POS
215   start  ext VREF_PD      65536              8
216   add    r16 ANCHOR_D     ext QUOT           16     r21 SEG_D
217   start  ext VREF_PQ      65536              8
218   add    r17 ANCHOR_Q     ext QUOT           16     r22 SEG_Q
219   start  r16 ANCHOR_D     ext QUOT           16     r16 ANCHOR_D
220   start  r17 ANCHOR_Q     ext QUOT           16     r17 ANCHOR_Q
221   start  r21 SEG_D        reg r21 SEG_D      20
222   add    r22 SEG_Q        reg r22 SEG_Q      20     r23 SEG_SQ
223   start  r21 SEG_D        reg r16 ANCHOR_D   14
224   add    r22 SEG_Q        reg r17 ANCHOR_Q   14     r24 NB
225   start  ext RESULT       16                 0                       UNIT              SCALED
226   start  r23 SEG_SQ       reg r20 C          12
227   add    r24 NB           reg r24 NB         18     r18 DISC
257   start  ext RESULT       65536              16
258   add    r24 NB           ext SIGN_NB        6      r25 W
278   start  ext VREF_PD      65536              16
279   add    r21 SEG_D        ext QUOT_LESS_ONE  24     r26 D_LIM
280   start  ext VREF_PQ      65536              16
281   add    r22 SEG_Q        ext QUOT_LESS_ONE  24     r27 Q_LIM
282   start  ext RESULT       16                 0                       UNIT              LIMIT
283   start  r11 ALPHA_REST   65536              16
284   add    r26 D_LIM        ext COS            16
285   add    r27 Q_LIM        ext SIN_NEG        16     r13 VALPHA
286   start  r12 BETA_REST    65536              16
287   add    r26 D_LIM        ext SIN            16
288   add    r27 Q_LIM        ext COS            16     r14 VBETA
289   start  r21 SEG_D        ext QUOT_LESS_ONE  24     r4 DV_D
290   start  r22 SEG_Q        ext QUOT_LESS_ONE  24     r5 DV_Q
291   start  r13 VALPHA       65536              16     r19 ALPHA_TOT
292   start  r14 VBETA        65536              16     r20 BETA_TOT
317   start  ext CORDIC_X     65536              16                      VEC               BACKSTOP
345   start  ext CORDIC_X     65536              16     r13 VALPHA              BACKSTOP
346   add    r19 ALPHA_TOT    -65536             16     r11 DELTA_ALPHA
347   start  ext CORDIC_Y     65536              16     r14 VBETA               BACKSTOP
348   add    r20 BETA_TOT     -65536             16     r12 DELTA_BETA
349   start  r13 VALPHA       -65536             17
350   add    r14 VBETA        113512             17     r16 VB
351   start  r13 VALPHA       -65536             17
352   add    r14 VBETA        -113512            17     r17 VC
355   start  ext MAX          -65536             17
356   add    ext MIN          -65536             17     r18 V0_MM
357   start  r2 VP            65536              16
358   add    ext MAX          -65536             16     r19 Z_HI
359   start  r3 VN            -65536             16
360   add    ext MIN          -65536             16     r20 Z_LO
361   start  r13 VALPHA       65536              16
362   add    r18 V0_MM        65536              16     r21 LEVEL_A
363   start  r16 VB           65536              16
364   add    r18 V0_MM        65536              16     r22 LEVEL_B
365   start  r17 VC           65536              16
366   add    r18 V0_MM        65536              16     r23 LEVEL_C
369   start  ext RAW_ICA      ext SIGN_A         0
370   add    ext RAW_ICB      ext SIGN_B         0
371   add    ext RAW_ICC      ext SIGN_C         0      r24 NP_SENS                        SENS
372   start  r7 NP_POS        65536              16     r25 NP                  SENS_NEG
373   start  r8 NP_NEG        65536              16     r25 NP                  SENS_POS
374   start  r18 V0_MM        65536              16
376   add    r25 NP           65536              16     r26 V0           ZERO              ZERO
379   start  r13 VALPHA       65536              16
380   add    r26 V0           65536              16     r27 PHASE_A
381   start  r16 VB           65536              16
382   add    r26 V0           65536              16     r28 PHASE_B
383   start  r17 VC           65536              16
384   add    r26 V0           65536              16     r29 PHASE_C
385   start  r27 PHASE_A      reg r9 RECIP_P     15     r21 DUTY_A              UPPER_A
386   start  r27 PHASE_A      reg r10 RECIP_N    15     r21 DUTY_A              LOWER_A
387   start  r28 PHASE_B      reg r9 RECIP_P     15     r22 DUTY_B              UPPER_B
388   start  r28 PHASE_B      reg r10 RECIP_N    15     r22 DUTY_B              LOWER_B
389   start  r29 PHASE_C      reg r9 RECIP_P     15     r23 DUTY_C              UPPER_C
390   start  r29 PHASE_C      reg r10 RECIP_N    15     r23 DUTY_C              LOWER_C
391   start  r21 DUTY_A       ext T_HALF         20     r24 CMP_A        CMP               SAT_A
392   start  r22 DUTY_B       ext T_HALF         20     r25 CMP_B        CMP               SAT_B
393   start  r23 DUTY_C       ext T_HALF         20     r26 CMP_C        CMP               SAT_C
395   start  r4 DV_D          65536              16
396   add    r11 DELTA_ALPHA  ext COS            16
397   add    r12 DELTA_BETA   ext SIN            16     r4 DV_D                 BACKSTOP
398   start  r5 DV_Q          65536              16
399   add    r11 DELTA_ALPHA  ext SIN_NEG        16
400   add    r12 DELTA_BETA   ext COS            16     r5 DV_Q                 BACKSTOP
====  =====  ===============  =================  =====  ===============  =====  =========  ========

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
     - ``vbase_nd``
     - ``vbase_nq``
     - 0
     - steps 181 and 184
   * - F+292
     - ``CORDIC_VEC``
     - r13
     - r14
     - 0
     - step 317 and the next request
   * - F+320
     - ``CORDIC_ROT``
     - r6
     - 0
     - ``i_cordic_z``
     - steps 345 and 347

Every result is read while the CORDIC still holds it, that is after its
valid clock and before the next slot's result. Elaboration stops when a slot
row moves so that this no longer holds, when a request would read a register
before its write, when the cc exports (``CC_STEP_EXPORT_VREF_P``,
``CC_STEP_EXPORT_VREF_N``, ``CC_STEP_EXPORT_DAMP``) move to less than three
steps before their reads, when the negative-sequence bases of imb_cc are
written after F+152 (``CC_STEP_EXPORT_VBASE_N`` + 4 above 156), when the
helper operations below no longer meet their steps, or when a step outside
the named ``MOD_STEP_`` steps reads a CORDIC result, a helper result or a cc
export.

The dividend 2 - 2^-13 instead of 2 places a phase at exactly its half-link
at 1 - 2^-14 of the carrier. The rounding of the reciprocal and of ``B_REG``
then can never carry a compare value above T_HALF, so the backstop flag
reports only a real saturation, for half-links of up to 2 pu.

Vector limit
~~~~~~~~~~~~

The linear range ``VLIM`` (r6) is shared in a fixed order. The negative
sequence and the damping term are served first, and the positive sequence
gets the rest, VLIM+. A positive request p = (``vref_pd``, ``vref_pq``)
outside VLIM+ is moved along the segment from the anchor v_a = (``anchor_d``,
``anchor_q``) of imb_cc to the point where the segment crosses VLIM+. An
anchor outside VLIM+, which only a transient gives, is first scaled
radially onto it. The segment then leaves VLIM+ at the scaled anchor when
the request lies outward of it, and otherwise at the far side of the
circle, so the applied vector does not jump when the anchor crosses VLIM+.
A request inside VLIM+ passes unchanged, and a radial limit of the total
vector stays as a backstop. The segment and the scaling use the positive
vector alone.

#. The negative-sequence share is the magnitude of the base vector
   (``vbase_nd``, ``vbase_nq``), which imb_cc exports as its negative-sequence
   output without the proportional term (integrator, feedforward and
   decoupling). The CORDIC measures it at F+156. The proportional term is
   left out because the DDSRF cross terms swing it by tenths of a pu in a
   positive-sequence transient, which would take that much from VLIM+ in
   exactly the ticks in which the positive sequence needs it.
#. The damping magnitude is bounded by
   ``DAMP_BOUND = max(a, b) + floor((min(a, b) + 1) / 2)`` with
   ``a = |damp_alpha|`` and ``b = |damp_beta|``, saturated to 0x7FFF_FFFF
   (the magnitude of 0x8000_0000 counts as 0x7FFF_FFFF). The bound is never
   below the true magnitude and at most 11.8 % above it.
#. ``VLIM+ = max(0, VLIM - |vbase_n| - DAMP_BOUND)`` (r15, step 183). Steps
   184 and 185 keep the two shares in r30 and r31.
#. Steps 165 and 166 copy -256 v_a into r16 and r17 (Q3.28), and steps 168
   and 169 form ``RAD = |v_a|^2`` in Q12.20. The helper takes its root,
   ``|v_a|``, from F+173.
#. The helper divides VLIM+ by ``|v_a|`` from F+200. The quotient s is 1.0
   when the anchor lies inside VLIM+, and the scaled anchor is v_s = s v_a.
   Step 225 sets flag 7 when s is below 1.0.
#. Step 199 keeps ``|v_a|`` in r25 (Q3.28) in the start clock of the
   divide, and steps 202 to 208 form
   ``c = max(0, (VLIM+ - |v_a|) (VLIM+ + |v_a|))`` in Q3.28 (r20), with
   VLIM+ in Q3.28 from step 186 (``VLIM_FINE``).
#. Steps 215 to 220 form the segment ``d = p - v_s`` in r21 and r22
   (Q3.28), and replace r16 and r17 by -256 v_s.
#. Steps 221 to 227 form ``SEG_SQ = |d|^2`` (Q10.22), ``NB = -b`` with
   ``b = v_s . d`` (Q3.28) and ``DISC = |d|^2 c + b^2`` (Q8.24). The helper
   takes the root of ``DISC`` from F+231, which comes out in Q10.22, and
   steps 257 and 258 form ``W = root + |b|`` in Q10.22.
#. The helper divides from F+262. The quotient is ``t = c / W`` when b is
   positive (r24 negative) and ``t = W / |d|^2`` otherwise, at most 1.0,
   with c taken in Q10.22 (r20 shifted right by 6).
#. Steps 278 to 281 form ``D_LIM = vref_pd + (t - 1) d_d`` and
   ``Q_LIM = vref_pq + (t - 1) d_q``. Step 282 sets flag 6 when t is below
   1.0.
#. Steps 283 to 288 add (``D_LIM``, ``Q_LIM``) through the inverse Park to
   the negative sequence and the damping term of r11 and r12, which steps
   191 to 196 formed.
#. The CORDIC measures the total at F+292. Step 317 clamps its magnitude to
   ``VLIM`` and sets flag 0 when it is above. The CORDIC rotates (``VLIM``,
   0) to the angle of the total at F+320, and steps 345 and 347 write that
   vector over r13 and r14 when flag 0 is set.

The point on the segment solves ``|v_s + t d|^2 = VLIM+^2``, that is
``|d|^2 t^2 + 2 b t - c = 0``, whose larger root is
``t = (sqrt(b^2 + |d|^2 c) - b) / |d|^2 = c / (b + sqrt(b^2 + |d|^2 c))``.
The unit takes the first form for a b of zero or below and the second for a
positive b, so the quotient never comes from a difference of two nearly
equal terms. c is formed from the anchor before its scaling. An anchor
inside VLIM+ keeps s = 1.0 exactly, so v_s = v_a. An anchor outside has
``VLIM+^2 - |v_a|^2`` negative, so c = 0, the value of the scaled anchor on
the circle. The quotient is then 0 for a positive b, which applies the
scaled anchor, and ``2 |b| / |d|^2`` otherwise, which reaches 1.0 exactly
when the request lies inside VLIM+. A request inside
VLIM+ gives t of 1.0 or more, so the quotient saturates at 1.0,
``QUOT_LESS_ONE`` is 0 and the request passes exactly. With a zero anchor
the limit is the radial scaling of the request onto VLIM+.

For example, with VLIM+ = 1.0 pu:

.. list-table::
   :header-rows: 1

   * - Anchor
     - Request (d, q)
     - s
     - t
     - Applied (d, q)
   * - (0.95, 0.10)
     - (0.90, 0.30)
     - 1.0
     - 1.0
     - (0.900, 0.300), inside VLIM+
   * - (0.95, 0.10)
     - (1.20, 0.50)
     - 1.0
     - 0.149
     - (0.987, 0.160)
   * - (0.95, 0.10)
     - (1.10, -0.60)
     - 1.0
     - 0.295
     - (0.994, -0.107)
   * - (0.95, 0.10)
     - (-1.20, 0.50)
     - 1.0
     - 0.859
     - (-0.896, 0.443)
   * - (1.10, 0.30)
     - (1.20, 0.50)
     - 0.877
     - 0
     - (0.965, 0.263), the scaled anchor
   * - (1.10, 0.30)
     - (0.30, 1.20)
     - 0.877
     - 0.598
     - (0.567, 0.824)
   * - (1.10, 0.30)
     - (0.50, 0.20)
     - 0.877
     - 1.0
     - (0.500, 0.200), inside VLIM+
   * - (0, 0)
     - (1.20, 0.90)
     - 1.0
     - 0.667
     - (0.800, 0.600), radial

The factors of the products are ``B_REG`` reads of Q3.28 words, so they
carry 14 fractional bits, and the other operand keeps its full word. The
applied vector then stays within a few 1e-5 pu of the exact point at the
usual VLIM+ of 0.5 to 1.2 pu (see `Verification`_), except near a tangent of
the segment to the circle, where the crossing itself is ill-conditioned and
the error lies along the circle. c enters the discriminant as a 14-bit
factor, and its rounding of up to 2^-15 pu^2 moves the applied vector by up
to about 2^-16 / VLIM+ pu, which is 1.5e-5 pu at a VLIM+ of 1 pu and 7.6e-4
pu at 0.02 pu. The squared magnitude of the applied vector can then exceed
VLIM+^2 by about 2^-15 pu^2, and the radial backstop bounds the total
vector.

The words are sized for a VLIM+ below 1.5 pu and a request below 2 pu on
each axis, the reset output limit of imb_cc. In that range the segment, b,
c and the anchor stay inside the 8 pu of their Q3.28 words, ``|d|^2`` and
``W`` inside the 32 pu that the divide accepts in Q10.22, and the
discriminant inside the 128 pu^2 of Q8.24. Beyond it a
word can saturate and the applied vector can leave VLIM+, and again the
radial backstop bounds the total vector.

The helper (``imb_mod_limit``) is one shift-subtract unit that either takes
a root or divides, one result bit per clock. The root returns
``floor(sqrt(R * 2^20))`` for the radicand R (a 32-bit word), or 0 when R is
negative, so the root of a Q12.20 radicand is a Q12.20 magnitude and that
of a Q8.24 radicand a Q10.22 magnitude. Each root
takes 26 clocks, bringing down one bit pair of R followed by 20 zero bits
per clock. The divide limits its numerator N and divisor D to
[0, 2^27 - 1] (a negative one counts as 0) and returns
``floor(N * 2^16 / D)`` when N is below D and 65536 (1.0) when N is at least
D, 0 over 0 included. Each divide takes 16 clocks. A result is
readable from one clock after the last bit (27 clocks after the start of a
root, 17 after that of a divide) until the next start, as ``RESULT`` and,
for a quotient, ``QUOT`` and ``QUOT_LESS_ONE``. Each operation takes its
operands in its start clock.

.. list-table::
   :header-rows: 1

   * - Operation
     - Start
     - Operands
     - Result read by
   * - ``ROOT_ANCHOR``
     - F+173
     - R = r18 (``RAD``)
     - the divisor of ``DIV_SCALE``
   * - ``DIV_SCALE``
     - F+200
     - N = r15 (``VLIM_POS``), D = the root ``|v_a|``
     - steps 216 to 225
   * - ``ROOT_SEG``
     - F+231
     - R = r18 (``DISC``)
     - step 257
   * - ``DIV_SEG``
     - F+262
     - N = r20 >> 6 (c in Q10.22, arithmetic shift) and D = r25 (``W``) when r24 is negative, otherwise N = r25 and D = r23 (``SEG_SQ``)
     - steps 279 to 290

The outcomes of the limit, and the cover properties at the end of imb_mod
that count them in the tick in which the applied limit is written, are:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Condition
     - Applied positive d and q
     - Cover
   * - No limit
     - flags 0, 3 to 6 clear and VLIM+ above 0
     - ``vref_pd``, ``vref_pq``
     - ``c_lim_none``
   * - Segment
     - flag 6 set, flag 7 clear, VLIM+ above 0
     - the crossing of the segment from v_a with VLIM+
     - ``c_lim_segment``
   * - Segment from the scaled anchor
     - flags 6 and 7 set, VLIM+ above 0
     - the point where the segment from v_s leaves VLIM+
     - ``c_lim_scaled``
   * - VLIM+ zero
     - r15 = 0
     - 0, 0
     - ``c_lim_zero``
   * - Radial backstop
     - flag 0 set
     - total scaled to ``VLIM``
     - ``c_lim_backstop``
   * - Compare backstop
     - any of flags 3 to 5
     - compare values saturated
     - ``c_lim_cmp``

A further cover, ``c_lim_scaled_inside``, counts ticks in which the anchor
was scaled and the request passed inside VLIM+.

The radial backstop acts when the negative sequence with its proportional
term and the damping term leave less than the positive vector needs, that is
when the proportional term of v- is larger than the share it was not given,
or when ``|vbase_n| + DAMP_BOUND`` alone comes near VLIM. The rounding of the
sums and of the CORDIC magnitude can also set it for a few LSBs when all
parts reach their bounds in the same direction. With the reset value of
``K_LIM`` the limit is just below (Vp + Vn) / sqrt(3), the linear range of
min-max modulation of the whole link.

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

A phase that is zero or positive is divided by Vp (step 385, 387 or 389)
and a negative phase by Vn with the sign removed (step 386, 388 or 390). The
duty is multiplied by T_HALF and rounded to clocks, and the clamp to
``[0, T_HALF]`` sets the flag of that phase when it saturates. The shadow set
of the request is:

* ``cmp[p]`` = bits 15:0 of r24, r25 or r26 (phase a, b, c),
* ``upper[p]`` set when r27, r28 or r29 is zero or positive.

``o_cmp_sat`` is asserted in the clock of ``o_shadow_req`` when flag 3, 4 or
5 is set. imb_regs keeps it as the sticky ``cmp_sat`` status bit.

Limit fed back to imb_cc
------------------------

imb_cc runs its anti-windup against the voltage that was applied, so the unit
tells it, in the positive frame, how the request of the previous tick was
changed. Without the radial backstop the differences are exact:
``DV_D = (t - 1) d_d`` (step 289) and ``DV_Q = (t - 1) d_q`` (step 290) are
the same rounded products that steps 279 and 281 add to the request, so
``DV_D = D_LIM - vref_pd`` and ``DV_Q = Q_LIM - vref_pq`` bit for bit. When
flag 0 is set, steps 395 to 400 add the change of the total vector by the
backstop, ``DELTA = (r13, r14) - (r19, r20)`` after step 347,
projected on the positive frame with the modulation angle:
``DV_D += DELTA_ALPHA cos + DELTA_BETA sin`` and
``DV_Q += -DELTA_ALPHA sin + DELTA_BETA cos``. In a backstop tick the
differences are therefore the applied minus the requested whole vector
(both sequences and the damping term) projected on the positive frame,
which includes the share of the cut that fell on the negative sequence and
the damping term. The negative-sequence integrators of imb_cc use
``backstop_cur`` for that share.

``o_exp`` carries the current copy of the following fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Type
     - Next copy, written at F+404 of tick k
     - Reset
   * - ``dv_d_cur``
     - ``q_t``, Q12.20
     - r4 (``DV_D``)
     - 0
   * - ``dv_q_cur``
     - ``q_t``, Q12.20
     - r5 (``DV_Q``)
     - 0
   * - ``backstop_cur``
     - logic
     - flag 0 (radial backstop)
     - 0
   * - ``limit_cur``
     - logic
     - any of flags 0 and 6 (vector limit) or of flags 3 to 5
     - 0
   * - ``sat_cur``
     - logic
     - any of flags 3 to 5 (compare backstop)
     - 0
   * - ``limit_cur_valid``
     - logic
     - set when the next copy was written in tick k
     - 1

The next copy moves to the current copy at F of tick k+1, so imb_cc reads the
limit of tick k during the whole of tick k+1. After reset the current copy is
the open limit (both differences 0, every flag clear) and valid, and the next
copy counts as written, so the first tick reads a valid open limit. If a
frame strobe comes before F+404 of the tick, ``limit_cur_valid`` is clear for
the following tick and an assertion fails. T_HALF is at least 512 clocks, so
this does not happen in operation.

The compare backstop (flags 3 to 5) counts as a limit in ``limit_cur`` and is
also reported alone in ``sat_cur``, because the voltage it removes is not
in the differences. The clamp of the zero sequence never counts: it moves
all three phases together, so the line voltages are still exactly the ones
requested, and reporting it would stop the integrators of imb_cc for
nothing. For example, with Vp = 1.05, Vn = 0.95, a 1.0 pu vector (inside the
limit of 1.155) and ``K_NP`` = 3.5, the offset of 0.35 pu is clamped on every
tick while the differences stay 0 and the flags stay clear.

Shares of the linear range
--------------------------

imb_cc builds the feasible limit of its next tick from the shares that the
vector limit of this tick took from VLIM. ``o_exp`` carries them straight
from the register file, so each field is written once in the tick and holds
until the same step of the next tick.

.. list-table::
   :header-rows: 1

   * - Field
     - Register
     - Written at step
     - Valid from
   * - ``vlim_pos``
     - r15 (``VLIM_POS``)
     - 183
     - F+187
   * - ``vn_share``
     - r30 (``VN_SHARE``), the CORDIC magnitude of the base vector
     - 184
     - F+188
   * - ``damp_share``
     - r31 (``DAMP_SHARE``), ``DAMP_BOUND``
     - 185
     - F+189

A read before F+187 of a tick returns the values of the tick before, and the
reset value of all three is 0. ``VLIM+ = max(0, VLIM - vn_share -
damp_share)`` holds bit for bit in every tick.

Cross-unit reads
----------------

.. list-table::
   :header-rows: 1

   * - Input
     - Read at steps
     - Written by
   * - ``vref_pd``, ``vref_pq``
     - 215, 217, 278, 280
     - imb_cc, ``CC_STEP_EXPORT_VREF_P`` (170)
   * - ``vref_nd``, ``vref_nq``
     - 191, 192, 194, 195
     - imb_cc, ``CC_STEP_EXPORT_VREF_N`` (132)
   * - ``vbase_nd``, ``vbase_nq``
     - the CORDIC request at F+156
     - imb_cc, valid with ``vref_n_valid``, from ``CC_STEP_EXPORT_VBASE_N`` (131)
   * - ``damp_alpha``, ``damp_beta``
     - 193, 196, and through ``DAMP_BOUND`` at 182 and 185
     - imb_cc, ``CC_STEP_EXPORT_DAMP`` (104)
   * - ``anchor_d``, ``anchor_q``
     - 165, 166
     - imb_cc, valid with ``anchor_valid``
   * - ``sin_mod_cur``, ``cos_mod_cur``
     - 191 to 288 and 395 to 400
     - imb_sync, in the previous tick

An assertion checks the valid bit of each of these inputs in the read clock
of every step that uses it, and another checks that every CORDIC result the
unit reads belongs to it. Two more check the limited vector at F+286. It
equals the request whenever flag 6 is clear. Whenever flag 6 is set and the
inputs lie in the range above, its squared magnitude is at most
``(VLIM+ + 2^-10)^2 + 2^-14``.

Reset
-----

Reset clears the register file, the flags and the accumulator, the count
and result of the helper, the latched run state and half period, and the
clock count, which then stays idle until the next F. A reset in the middle of a tick abandons it with no shadow
request.

Verification
------------

The unit test (``make test-mod``) drives imb_mod and imb_cordic with 132
directed vectors, once from reset and once more with a reset in the middle
of a tick before every seventh vector and a frame strobe in the first clock
after it. The testbench drives the base vector (``vbase_nd``, ``vbase_nq``)
apart from the negative-sequence reference, and its own anchor
(``anchor_d``, ``anchor_q``) with ``anchor_valid`` set, for every vector.
Every vector is checked in three ways:

* Against the integer model of this page (``ModUnit`` in the reference
  model): the register file and the flags at the shadow request and at
  ``o_done``, the shadow set, and the applied limit fed back to imb_cc must
  match bit for bit.
* Against a floating-point model of the equations: compare values within 2
  clocks, the line voltages applied by the compare values within 2.5 clocks
  of the larger half-link of the limited reference, and the three shares
  within 1e-4 pu. Where the request and the total vector lie more than 1e-4
  pu from VLIM+ and VLIM, the differences fed back to imb_cc must be within
  2e-4 pu and the limit, backstop, compare-saturation and ``LIMIT`` flags
  equal to the float ones, and where the anchor also lies that far from
  VLIM+, so must ``SCALED``.
  Each class of vector also names the outcome of the limit and the side of
  VLIM+ on which its anchor lies, which the float model must show. For a
  limited request the three bounds on the compare values, the line voltages
  and the differences widen by the rounding bound of c above, 2^-16 / VLIM+
  pu (twice that for a line voltage), which matters below a VLIM+ of 0.1 pu.
* In the testbench: the shares on ``o_exp`` equal r30, r31 and r15 at the
  end of every tick, and in clock F+186 of the next tick they still hold the
  values of the tick before (0 after a reset).

The vectors cover the sector boundaries every 30 degrees on a balanced link,
overmodulation on a sagging and unbalanced link (Vp = 0.80, Vn = 0.70), the
zero-sequence clamp case above, both sequences with damping inside the
range, and a ``K_LIM`` of 0.75 that leaves the carrier as the backstop. The
limit vectors add, on a link of 2 pu (VLIM = 1.1547 pu):

* exporting and importing requests moved towards an anchor inside VLIM+,
  with the total at every 30 degrees,
* requests in every quadrant towards one anchor, the anchors of an importing
  and of an exporting reference, and an anchor in the third quadrant,
* a zero anchor, which makes the limit radial,
* an anchor outside VLIM+ with the request beyond it, beside it and inside
  VLIM+, and one far outside (3.0, -2.0),
* requests inside VLIM+, at its edge and equal to the anchor,
* anchors 2e-5 pu inside and outside VLIM+ with the request on the far side,
  where the applied vector must not jump,
* a VLIM+ of about 0.02 pu left by a large base vector, with a zero anchor
  and with an anchor inside it,
* both sequences and the damping term at the limit, with the base vector
  smaller than the reference,
* a base vector that leaves no share to the positive sequence, and one well
  below its reference, so that the radial backstop acts.

Every outcome of the limit table and both sides of the anchor must be
reached. The last run of ``make test-mod`` measured a largest difference of
6.1e-4 pu fed back to imb_cc against the float model at a VLIM+ of 0.02 pu,
1.05e-5 pu at the VLIM+ of the other vectors, and 1.2e-6 pu in the shares.

The control-datapath harness (``make test-ctrl_random``) compares three runs
of 1,500 random ticks with the integer model and counts each outcome of the
limit over the matched ticks. Every 250 frames it lowers the link for 24
frames to 0.45, 0.75 or 0.95 pu per half, and a run fails when an outcome
is never reached. imb_cc exports a copy of its negative-sequence reference
as the base vector, so the harness forces the base vector to the
negative-sequence integrators of imb_cc (``xd-``, ``xq-``) and the model
reads the same registers. The share of VLIM is then taken from a vector that
differs from the one that is applied.
