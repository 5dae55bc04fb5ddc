Current control
===============

imb_cc closes the grid-current loop in the positive-sequence dq frame. It
calibrates the six current channels, transforms the grid current with the
predicted angle of imb_sync, runs one PI controller per axis with omega L
decoupling and grid-voltage feedforward, and computes the capacitor-current
damping term in alpha-beta. All arithmetic runs on the unit's own engine
(doc/engine.rst) through a fixed table of 132 steps. A little side logic
beside the engine latches ``run``, rounds omega for the B operand, forms the
integrator conditions and the limit pairs, and keeps the valid bits of the
exports.

The negative-sequence controller is not built yet. Its steps, registers and
bank words are reserved (see `Reserved for the negative sequence`_), and its
two outputs are written as zero every tick, so imb_mod can already read them.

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
     - Frame strobe F. Must not be asserted while the engine is busy.
   * - ``i_frame``
     - in
     - ``frame_t``
     - Raw words of channels 3 to 8 and the normalisation word. Must hold from
       F+1 to F+11.
   * - ``i_run``
     - in
     - logic
     - Gates enabled and not tripped. Sampled at F.
   * - ``i_coef``
     - in
     - ``cc_coef_t``
     - Active bank (doc/regs_cc.rst). Must hold from F to ``o_done``.
   * - ``i_sync_exp``
     - in
     - ``sync_exp_t``
     - Reads ``sin_cur``, ``cos_cur``, ``omega_cur``, ``vp_d`` and ``vp_q``.
   * - ``i_mod_exp``
     - in
     - ``mod_exp_t``
     - Reads ``limit_cur``, the limit imb_mod applied in the previous tick.
   * - ``o_exp``
     - out
     - ``cc_exp_t``
     - Voltage references and damping term, with valid bits.
   * - ``o_norm[5:0]``
     - out
     - ``q_t``
     - Normalised iga, igb, igc, ica, icb, icc for the auto offset.
   * - ``o_done``
     - out
     - logic
     - One clock at F+135, after the last write-back.

Timing
------

Step k reads its operands in clock F+1+k and writes back in clock F+3+k, so
its result is visible from clock F+4+k. The engine is busy from F+1 to F+134
and ``o_done`` is asserted in F+135. The exports and their valid bits are
listed below. A valid bit is cleared in the clock after F and set in the clock
after the write-back of its step, so a consumer step j may read the value when
j is at least the export step plus three.

.. list-table::
   :header-rows: 1

   * - Result
     - Registers
     - Valid bit
     - Export step
     - Valid from
   * - ``damp_alpha``, ``damp_beta``
     - r21, r22
     - ``damp_valid``
     - 39 (``CC_STEP_EXPORT_DAMP``)
     - F+43
   * - ``vref_pd``, ``vref_pq``
     - r30, r31
     - ``vref_p_valid``
     - 110 (``CC_STEP_EXPORT_VREF_P``)
     - F+114
   * - ``vref_nd``, ``vref_nq``
     - r32, r33
     - ``vref_n_valid``
     - 131 (``CC_STEP_EXPORT_VREF_N``)
     - F+135

imb_regs swaps the active bank at an apex. F follows the apex by 1.5 R
modulator bits (6 R clocks) plus a few clocks, so the whole tick of imb_cc
ends about 6 R + 140 clocks after the apex, well before the next apex at
every OSR and T_HALF that the measurement allows. The bank is therefore
constant within a tick.

The export values are the engine registers themselves, so they hold their
last value between ticks and change only at their own write-back. Note that
``vref_pd`` is written at step 106, four steps before its valid bit, and
``damp_alpha`` at step 37.

Cross-unit reads
----------------

Every read of another unit's result is checked by an assertion on its valid
bit in the read clock of the step.

.. list-table::
   :header-rows: 1

   * - Value
     - Read at steps
     - Valid bit checked
   * - ``cos_cur``, ``sin_cur`` (Park, theta(k|k-1))
     - 24 to 27
     - ``trig_cur_valid``
   * - ``omega_cur`` (decoupling, omega(k-1))
     - 96, 97
     - ``omega_cur_valid``
   * - ``vp_d``, ``vp_q`` (feedforward, same tick)
     - 105, 109
     - ``vp_dq_valid``
   * - ``limit_cur`` (anti-windup, previous tick)
     - 99, 101
     - ``limit_cur_valid``

imb_sync exports v+dq at its step 49, and an elaboration check in imb_cc
fails if the feedforward steps are not at least three steps later.

Engine inputs
-------------

.. list-table::
   :header-rows: 1

   * - Operand
     - Index
     - Value
   * - ``A_EXT``
     - 0 to 5
     - Raw words of channels 3 to 8 (iga, igb, igc, ica, icb, icc), 26 bits
       sign-extended to 32.
   * - ``A_EXT``
     - 6, 7
     - ``vp_d``, ``vp_q``
   * - ``B_EXT``
     - 0
     - ``i_frame.norm.mant`` (always below 2^17, so positive)
   * - ``B_EXT``
     - 1, 2
     - ``cos_cur``, ``sin_cur`` (Q2.16)
   * - ``B_EXT``
     - 3
     - ``omega_cur`` rounded to Q3.14 (below)
   * - ``shift_ext``
     - 
     - ``i_frame.norm.shift``
   * - limit pair 1
     - 
     - (``~int_max``, ``int_max``)
   * - limit pair 2
     - 
     - (``~out_max``, ``out_max``)
   * - condition 0
     - 
     - ``run_r``
   * - condition 1
     - 
     - ``run_r`` and not (``limit_cur`` and f0 = f2)
   * - condition 2
     - 
     - ``run_r`` and not (``limit_cur`` and f1 = f3)

Conditions 3 to 7 and limit pairs 0 and 3 to 15 are zero. ``run_r`` is
``i_run`` sampled at F. It resets to 0.

The B operand of omega is ``floor((omega_cur + 32) / 64)``, saturated to
[-2^17, 2^17 - 1]. This is the same rounding as ``B_REG`` but to 14
fractional bits, so omega keeps the precision of a Q3.14 coefficient. The
register operand ``B_REG`` keeps only 6 fractional bits of a Q12.20 value and
is not used in this table.

The low limit of each pair is the bitwise inverse of the bank word, which is
the negated word minus one LSB (2^-20 pu). This saves a 32-bit negator per
pair. Both limit words must be non-negative.

Controller
----------

In real numbers, with the bank values as read in doc/regs_cc.rst, one tick
computes the following, in this order.

#. Calibration of every channel c: ``n_c = raw_c * mant / 2^shift``,
   ``i_c = (n_c - ofs_c) * gain_c``. ``n_c`` is kept in r0 to r5 and drives
   ``o_norm``.
#. Clarke of both currents: ``alpha = (2 a - b - c) / 3``,
   ``beta = (b - c) / sqrt 3``, with the coefficients 87381, -43691 and
   +-75674 at shift 17.
#. Park with the predicted angle: ``id = alpha cos + beta sin``,
   ``iq = beta cos - alpha sin``.
#. Damping: ``damp = k_d * (ig - ic)`` in alpha and beta. This is minus k_d
   times the capacitor current, and imb_mod adds it to the voltage reference.
#. Errors: ``ed = id_ref - id``, ``eq = iq_ref - iq``. Flags f0 and f1 store
   their signs.
#. Integrators: while ``run_r`` is low, ``xd`` and ``xq`` are set to 0 (their
   reset value). Otherwise ``xd = clamp(xd + ki_ts * ed, int_max)`` when
   condition 1 holds and ``xd`` is kept when it does not, and likewise ``xq``
   with condition 2.
#. Outputs: ``vd = clamp(kp * ed + xd + k_ff * vp_d - x_dec * omega * iq,
   out_max)`` and ``vq = clamp(kp * eq + xq + k_ff * vp_q + x_dec * omega *
   id, out_max)``. Flags f2 and f3 store their signs.

The integrator is updated before the output, so the output of tick k already
contains ``ki_ts * e(k)``. The decoupling assumes that the grid current flows
from the converter into the grid and that the dq frame turns with positive
theta, so the converter voltage is ``v = vg + L di/dt + j omega L i``.

Anti-windup and restart
~~~~~~~~~~~~~~~~~~~~~~~

imb_mod reports in ``limit_cur`` whether it had to limit the output of the
previous tick. While it does, an axis integrates only when its error and its
previous output have opposite signs, which is when the integrator moves the
output back towards the linear range. The integrator therefore never grows
against the limit, and it starts to unwind in the first tick in which the
error reverses, even while the limit is still active. When ``limit_cur``
clears, both axes integrate normally again. The integrator clamp bounds the
state in every case. The output clamp is a backstop for a wrong bank and must
be set wider than the range of imb_mod, because it does not stop the
integrators.

While the gates are disabled or tripped (``run`` low at F), the grid current
is the capacitor current, about 0.05 pu against a zero reference. Integrating
it with ``ki_ts`` = 0.005 would wind up 1 pu in 0.25 s, so both integrators
are forced to 0 every tick instead. In the first tick with ``run`` high they
start from 0, and the output is ``kp * e + ki_ts * e`` plus feedforward and
decoupling. A change of ``i_run`` after F takes effect in the next tick.

Arithmetic
----------

The engine rounds each product half up at its own shift and saturates the
sum as doc/engine.rst describes. The schedule below is the complete
definition of the unit's arithmetic. Operand columns use ``rN`` for register
N, ``ext N`` for an ``A_EXT`` or ``B_EXT`` input, ``bank N`` for bank word N
(all 32 bits as A, bits 17:0 as B), ``one`` for ``A_ONE`` and ``imm V`` for
the immediate. ``frame`` as shift means ``shift_ext``. ``cN = V`` is a
predicate on unit condition N, so predicate index 8+N. ``sign fN`` stores the
sign of the written value in engine flag N. Rows with ``nop`` are bubbles.

Multiplying by ``imm 65536`` or ``imm -65536`` at shift 16 copies or negates
a word exactly, and a start step on ``one`` times ``imm 0`` writes zero.

.. _cc-schedule:

=======  =====  =======  ==========  =====  ====  =====  =========  =======  ===========================
Step     Op     A        B           Shift  Dest  Clamp  Predicate  Flag     Result
=======  =====  =======  ==========  =====  ====  =====  =========  =======  ===========================
0        start  ext 0    ext 0       frame  r0    -      -          -        iga normalised
1        add    bank 0   imm -65536  16     r6    -      -          -        iga minus offset
2        start  ext 1    ext 0       frame  r1    -      -          -        igb normalised
3        add    bank 2   imm -65536  16     r7    -      -          -        igb minus offset
4        start  ext 2    ext 0       frame  r2    -      -          -        igc normalised
5        add    bank 4   imm -65536  16     r8    -      -          -        igc minus offset
6        start  ext 3    ext 0       frame  r3    -      -          -        ica normalised
7        add    bank 6   imm -65536  16     r9    -      -          -        ica minus offset
8        start  ext 4    ext 0       frame  r4    -      -          -        icb normalised
9        add    bank 8   imm -65536  16     r10   -      -          -        icb minus offset
10       start  ext 5    ext 0       frame  r5    -      -          -        icc normalised
11       add    bank 10  imm -65536  16     r11   -      -          -        icc minus offset
12       start  r6       bank 1      14     r6    -      -          -        iga calibrated
13       start  r7       bank 3      14     r7    -      -          -        igb calibrated
14       start  r8       bank 5      14     r8    -      -          -        igc calibrated
15       start  r9       bank 7      14     r9    -      -          -        ica calibrated
16       start  r10      bank 9      14     r10   -      -          -        icb calibrated
17       start  r11      bank 11     14     r11   -      -          -        icc calibrated
18       start  r6       imm 87381   17     -     -      -          -        -
19       add    r7       imm -43691  17     -     -      -          -        -
20       add    r8       imm -43691  17     r12   -      -          -        ig alpha
21       start  r7       imm 75674   17     -     -      -          -        -
22       add    r8       imm -75674  17     r13   -      -          -        ig beta
23       start  r12      imm -65536  16     r16   -      -          -        minus ig alpha
24       start  r12      ext 1       16     -     -      -          -        -
25       add    r13      ext 2       16     r17   -      -          -        id+
26       start  r13      ext 1       16     -     -      -          -        -
27       add    r16      ext 2       16     r18   -      -          -        iq+
28       start  r9       imm 87381   17     -     -      -          -        -
29       add    r10      imm -43691  17     -     -      -          -        -
30       add    r11      imm -43691  17     r14   -      -          -        ic alpha
31       start  r10      imm 75674   17     -     -      -          -        -
32       add    r11      imm -75674  17     r15   -      -          -        ic beta
33       start  r12      imm 65536   16     -     -      -          -        -
34       add    r14      imm -65536  16     r19   -      -          -        ig minus ic, alpha
35       start  r13      imm 65536   16     -     -      -          -        -
36       add    r15      imm -65536  16     r20   -      -          -        ig minus ic, beta
37       start  r19      bank 16     14     r21   -      -          -        damping alpha
38       nop    -        -           -      -     -      -          -        bubble
39       start  r20      bank 16     14     r22   -      -          -        damping beta
40-89    nop    -        -           -      -     -      -          -        reserved, negative sequence
90       start  one      imm 0       0      r28   -      c0 = 0     -        hold xd+ at zero
91       start  one      imm 0       0      r29   -      c0 = 0     -        hold xq+ at zero
92       start  bank 19  imm 65536   16     -     -      -          -        -
93       add    r17      imm -65536  16     r23   -      -          sign f0  ed+
94       start  bank 20  imm 65536   16     -     -      -          -        -
95       add    r18      imm -65536  16     r24   -      -          sign f1  eq+
96       start  r17      ext 3       14     r25   -      -          -        omega id+
97       start  r18      ext 3       14     r26   -      -          -        omega iq+
98       start  r28      imm 65536   16     -     -      -          -        -
99       add    r23      bank 13     18     r28   1      c1 = 1     -        xd+
100      start  r29      imm 65536   16     -     -      -          -        -
101      add    r24      bank 13     18     r29   1      c2 = 1     -        xq+
102      start  r26      imm -65536  16     r27   -      -          -        minus omega iq+
103      start  r23      bank 12     14     -     -      -          -        -
104      add    r28      imm 65536   16     -     -      -          -        -
105      add    ext 6    bank 15     14     -     -      -          -        -
106      add    r27      bank 14     14     r30   2      -          sign f2  vref d+
107      start  r24      bank 12     14     -     -      -          -        -
108      add    r29      imm 65536   16     -     -      -          -        -
109      add    ext 7    bank 15     14     -     -      -          -        -
110      add    r25      bank 14     14     r31   2      -          sign f3  vref q+
111-126  nop    -        -           -      -     -      -          -        reserved, negative sequence
127      start  one      imm 0       0      r32   -      -          -        vref d- (zero)
128-130  nop    -        -           -      -     -      -          -        reserved, negative sequence
131      start  one      imm 0       0      r33   -      -          -        vref q- (zero)
=======  =====  =======  ==========  =====  ====  =====  =========  =======  ===========================

The table is the constant ``CC_TABLE`` in rtl/pkg/imb_sched_cc.svh, and the
cc test compares the two row by row.

Registers and flags
-------------------

.. list-table::
   :header-rows: 1

   * - Registers
     - Content
   * - r0 to r5
     - Normalised iga, igb, igc, ica, icb, icc
   * - r6 to r11
     - The same channels minus offset, then calibrated in place (pu)
   * - r12, r13
     - Grid current alpha, beta
   * - r14, r15
     - Converter current alpha, beta
   * - r16
     - Minus grid current alpha
   * - r17, r18
     - id+, iq+
   * - r19, r20
     - Grid minus converter current, alpha and beta
   * - r21, r22
     - Damping term alpha, beta (export)
   * - r23, r24
     - Errors ed+, eq+
   * - r25, r26, r27
     - omega id+, omega iq+, minus omega iq+
   * - r28, r29
     - Integrators xd+, xq+
   * - r30, r31
     - vref d+, q+ (export)
   * - r32, r33
     - vref d-, q- (export, zero for now)
   * - r34 to r47
     - Reserved for the negative sequence
   * - r48 to r63
     - Unused

Every register resets to 0 (``CC_REG_RESET``). The engine flags are f0 sign
of ed+, f1 sign of eq+, f2 sign of vref d+ and f3 sign of vref q+. Flags f4
to f7 are reserved for the same four signs of the negative sequence. Flags
reset to 0 and keep their value between ticks, so in tick k the anti-windup
compares the error of tick k with the output of tick k-1.

Reset and the first tick
------------------------

After reset every register, flag, valid bit and ``run_r`` is 0, so the
exports read as zero and not valid until their steps run. The first tick
after reset computes from zero integrators and takes the previous outputs as
positive. An ``i_start`` in the first clock after the reset ends is accepted.
A reset in the middle of a tick abandons it, and the engine and the valid
bits restart from their reset values.

Reserved for the negative sequence
----------------------------------

The dual-sequence controller will add the DDSRF decoupling and a dq- PI
without moving any of the steps above. Its front end (Park with -theta,
sin and cos of 2 theta by the double-angle identities, the decoupling cells
and their filters) goes into steps 40 to 89, where it can rewrite id+ and
iq+ in r17 and r18 before the positive-sequence errors read them at steps 93
and 95. Its PI goes into steps 111 to 131 with the same layout as steps 90 to
110, so vref d- and q- keep their registers r32, r33 and their export step
131. It will use registers r34 to r47, flags f4 to f7, conditions 3 and 4,
``A_EXT`` 8 and 9 for ``vn_d`` and ``vn_q``, and bank words 21 to 26
(doc/regs_cc.rst). Until then steps 127 and 131 write zero to r32 and r33.

Verification
------------

The cc test (``make test-cc``) runs imb_cc with its engine in a testbench
that holds a floating-point model of the controller and, in the closed-loop
cases, an integrating dq plant with one tick of transport delay. Every tick
it compares the currents, integrators, outputs and damping term with the
model within 2e-4 pu, and checks the clock of each valid bit and of
``o_done``. The test script then checks this document against the compiled
table and bank, and replays every logged tick through the engine model with
the side logic above, which must match the register file and flags bit for
bit.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``reset``
     - State after reset, the first tick, a reset in mid-tick and a strobe in
       the first clock after it
   * - ``transforms``
     - Calibration with unequal gains and offsets at OSR 32, 200 and 256,
       Clarke, Park at 24 angles, damping and ``o_norm``
   * - ``decoupling``
     - Sign and size of omega L decoupling on each axis at omega 1.0 and 1.2
   * - ``step``
     - Reference step on the closed loop, settling and overshoot
   * - ``hold``
     - 300 ticks with ``run`` low and 0.05 pu of capacitor current, exact
       zero integrators, release in the first tick, ``run`` changing after F
   * - ``windup``
     - Integrators frozen for 50 ticks with ``limit_cur`` held, unwinding
       when the error reverses under the limit, integrator clamp
   * - ``recovery``
     - Step into a vector voltage limit fed back as ``limit_cur``, settling
       without overshoot above 5 %
