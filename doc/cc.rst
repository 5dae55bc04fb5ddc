Current control
===============

imb_cc closes the grid-current loop in both sequence frames. It calibrates
the six current channels, transforms the grid current into the positive and
the negative dq frame with the predicted angle of imb_sync, separates the two
sequences by DDSRF decoupling, runs one PI controller per axis and sequence
with omega L decoupling and grid-voltage feedforward, and computes the
capacitor-current damping term in alpha-beta. The damping term leaves out
the capacitor current at the fundamental, which it predicts from the grid
voltage sequences of imb_sync, so only the filter resonance is damped. Beside
each negative-sequence output the unit exports the same output without its
proportional term, which imb_mod takes as the negative-sequence share of its
linear range. The positive-frame
integrators track the voltage that imb_mod applied in the previous tick, and
the negative-frame integrators hold when the radial backstop of imb_mod
acted. While the gates are off, every integrator is preset so that the first
tick with the gates on applies the grid voltage, and a commit that changes
``k_ff`` moves the integrators so that the applied voltage does not step.
Before the positive PI the references are cut to what the source voltage,
the link and the current limit allow (Feasible reference, below), and the
cut and the steady-state converter voltage of the reference in use (the
anchor) are exported. The cut uses only quantities of the previous tick and
the references, which are current from the apex, so it runs from the apex,
in the idle time before the sample, and adds nothing to the latency. All
arithmetic runs on the unit's own engine (doc/engine.rst) through two fixed
tables: a frame table of 171 steps started at F and a cut table of 161
steps started at the apex, with a shift-subtract root and divide helper for
the admittance, the magnitudes and the quotients of the cut. A little side
logic beside the engine latches ``run`` and the reference source, keeps
``k_ff`` of the last tick, rounds omega and negates sine for the B operand,
selects the table, the current references and the preset gains, forms the
integrator conditions, the limit pairs and the lag gain, starts the helper,
and keeps the flags of the cut and the valid bits of the exports.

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
   * - ``i_apex``
     - in
     - logic
     - Carrier apex, one clock. Starts the cut. Must not be asserted while
       the engine is busy, and F must follow it by at least 174 clocks.
   * - ``i_frame``
     - in
     - ``frame_t``
     - Raw words of channels 3 to 8 and the normalisation word. Must hold from
       F+7 to F+21.
   * - ``i_run``
     - in
     - logic
     - Gates enabled and not tripped. Sampled at F. While it is low the
       integrators are preset every tick.
   * - ``i_coef``
     - in
     - ``cc_coef_t``
     - Active bank (doc/regs_cc.rst). Must hold from the apex to ``o_done``.
   * - ``i_sync_exp``
     - in
     - ``sync_exp_t``
     - Reads ``sin_cur``, ``cos_cur``, ``omega_cur``, ``vp_d``, ``vp_q``,
       ``vn_d``, ``vn_q``, ``vp_alpha``, ``vp_beta``, ``vn_alpha``,
       ``vn_beta`` and, in the cut, ``vn_mag`` (``|v-dq|``) of the previous
       tick.
   * - ``i_mod_exp``
     - in
     - ``mod_exp_t``
     - Reads ``dv_d_cur``, ``dv_q_cur``, ``backstop_cur`` and ``sat_cur``,
       the per-axis differences, the radial backstop and the compare
       backstop of the previous tick, and in the cut ``damp_share`` as
       imb_mod wrote it in the previous tick. The assertion on VLIM' reads
       ``vlim_pos``, ``vn_share`` and ``damp_share``.
   * - ``i_outer_exp``
     - in
     - ``outer_exp_t``
     - Current references of imb_outer (current copy) and their
       ``ref_tick``.
   * - ``i_host_ref``
     - in
     - logic
     - ``OUTER_MODE.HOST_REF``. Sampled at the apex, and used by the cut
       and both controllers of the tick. 1 takes the references from the
       bank instead of imb_outer.
   * - ``i_vlim``, ``i_vlim_valid``
     - in
     - ``q_t``, logic
     - Linear range VLIM of imb_mod, read by the cut at the apex, so it is
       the VLIM of the previous tick, and its valid bit.
   * - ``i_imax``
     - in
     - ``q_t``
     - ``IMAX`` of the active outer bank. Must hold from the apex to the end
       of the cut.
   * - ``o_exp``
     - out
     - ``cc_exp_t``
     - Voltage references, negative-sequence bases, damping term, the dq
       currents of both sequences, the cut of the positive references with
       its ``cut_tick``, and the anchor, with valid bits.
   * - ``o_norm[5:0]``
     - out
     - ``q_t``
     - Normalised iga, igb, igc, ica, icb, icc for the auto offset.
   * - ``o_done``
     - out
     - logic
     - One clock at F+174, after the last write-back of the frame table.
       The cut raises no ``o_done``.

Timing
------

The engine runs the cut table from the apex and the frame table from F.
Step k of the cut table reads its operands in clock A+1+k, with A the apex
clock, and step k of the frame table in clock F+1+k. Each step writes back
two clocks after its read, so its result is visible from the third clock
after the read. The engine is busy from A+1 to A+173 and from F+1 to F+173,
because it runs the length of the longer table from either start, and
``o_done`` is asserted in F+174 only. F follows the apex by 6 R + 16 clocks,
at least 208 at the smallest OSR of 32, so the cut has ended before every
frame, and an elaboration check fails if the cut table grows past that.

The cut starts only at an apex that follows a frame, and at every apex
from reset to the first frame, because the first windows after a reset give
no frame. Until then every input of the cut holds its reset value and the
gates are off, so the repeated cut gives the same result. When a frame is
missing later, for example before the watchdog trips, the next apex starts
no cut, and the cut of the earlier apex, its
reference source (``OUTER_MODE.HOST_REF`` latched at that apex), its flags
and its anchor stay in force until the next frame. Each tick of the units
therefore sees exactly one step of the filters of VLIM'.

A valid bit of the frame exports is cleared in the clock after F and set in
the clock after the write-back of its step, so a consumer step j may read
the value when j is at least the export step plus three. The cut and the
anchor are cleared in the clock after the apex and stay valid through the
whole frame.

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
     - 104 (``CC_STEP_EXPORT_DAMP``)
     - F+108
   * - ``vref_pd``, ``vref_pq``
     - r30, r31
     - ``vref_p_valid``
     - 170 (``CC_STEP_EXPORT_VREF_P``)
     - F+174
   * - ``id_p``, ``iq_p``, ``id_n``, ``iq_n``
     - r17, r18, r35, r36
     - ``idq_valid``
     - 170 (same bit as ``vref_p_valid``)
     - F+174
   * - ``id_n_filt``, ``iq_n_filt``
     - r39, r40
     - ``idq_valid``
     - 170 (same bit as ``vref_p_valid``)
     - F+174
   * - ``vref_nd``, ``vref_nq``
     - r32, r33
     - ``vref_n_valid``
     - 132 (``CC_STEP_EXPORT_VREF_N``)
     - F+136
   * - ``vbase_nd``, ``vbase_nq``
     - r12, r13
     - ``vref_n_valid``
     - 131 (``CC_STEP_EXPORT_VBASE_N``)
     - F+136
   * - ``cut_d``, ``cut_q``, ``cut_d_act``, ``cut_q_act``, ``cut_ilim``,
       ``cut_tick``
     - r45, r46, two side flags and ``ref_tick`` of ``i_outer_exp``
     - ``cut_valid``
     - cut step 159 (``CC_CUT_STEP_EXPORT_CUT``)
     - A+163
   * - ``anchor_d``, ``anchor_q``
     - r42, r43
     - ``anchor_valid``
     - cut step 160 (``CC_CUT_STEP_EXPORT_ANCHOR``)
     - A+164

imb_regs swaps the active bank and imb_outer moves its references to the
current copy at the apex, in the clock before the first read of the cut.
The whole tick of imb_cc ends about 6 R + 190 clocks after the apex, well
before the next apex at every OSR and T_HALF that the measurement allows.
The bank and the outer references are therefore constant from the cut to
the end of the frame. ``OUTER_MODE`` is a plain register that you can write
at any time, so the side logic latches ``HOST_REF`` at the apex, and a write
between the apex and F takes effect at the next apex. ``cut_tick`` is the ``ref_tick`` of
the current copy, which changes only at an apex, when ``cut_valid`` falls.

The export values are the engine registers themselves, so they hold their
last value between ticks and change only at their own write-back. Note that
``vref_pd`` is written at step 166, four steps before its valid bit,
``vbase_nd`` at step 127, ``cut_d`` at cut step 157 and ``anchor_q`` at cut
step 155, that r42 holds minus ``anchor_d`` from cut step 150 to cut step
160, and that the dq currents are written twice in a tick, first before and
then after the decoupling (steps 47, 50, 52 and 54, then 57, 64, 67 and 70).
Only the second value is exported as valid. ``cut_d_act`` and ``cut_q_act``
follow r45 and r46 at once, so they are meaningful only while
``cut_valid`` is set.

The bases share r12 and r13 with the grid current in alpha-beta, which
steps 36 and 38 of the next tick write. You must therefore read
``vbase_nd`` and ``vbase_nq`` only while ``vref_n_valid`` is set. The
sharing saves two registers.

Cross-unit reads
----------------

Every read of another unit's result is checked by an assertion on its valid
bit in the read clock of the step. The assertions find the reading steps in
``CC_TABLE`` and ``CC_CUT_TABLE`` by their ``A_EXT`` and ``B_EXT``
operands.

.. list-table::
   :header-rows: 1

   * - Value
     - Read at steps
     - Valid bit checked
   * - ``cos_cur``, ``sin_cur`` (double angle and Park, theta(k|k-1))
     - 43 to 54
     - ``trig_cur_valid``
   * - ``omega_cur`` (decoupling and damping, omega(k-1))
     - 75, 76, 79, 80, 115, 116, 141, 142
     - ``omega_cur_valid``
   * - ``vp_alpha``, ``vp_beta``, ``vn_alpha``, ``vn_beta`` (damping, same
       tick)
     - 75, 76, 79, 80
     - ``v_ab_valid``
   * - ``vp_d``, ``vp_q`` (preset and feedforward, same tick)
     - 103, 106, 165, 169
     - ``vp_dq_valid``
   * - ``vp_d``, ``vp_q`` (cut, previous tick)
     - cut steps 7, 14, 29, 32
     - ``vp_dq_valid``, once a tick has ended since reset
   * - ``vn_d``, ``vn_q`` (preset and feedforward, same tick)
     - 118, 120, 126, 130
     - ``vn_dq_valid``
   * - ``vn_mag`` (cut, previous tick)
     - cut step 35
     - ``mag_valid``, once a tick has ended since reset
   * - ``i_vlim`` (cut, previous tick)
     - cut step 43, and the limit pair of cut step 38
     - ``i_vlim_valid``, once a tick has ended since reset
   * - ``damp_share`` (cut, previous tick)
     - cut step 39
     - none, imb_mod holds it from its write to the next one
   * - ``dv_d_cur``, ``dv_q_cur`` (tracking, previous tick)
     - 159, 162
     - ``limit_cur_valid``
   * - ``sat_cur``, ``backstop_cur`` (integrator conditions, previous tick)
     - 122, 124, 159, 162
     - ``limit_cur_valid``
   * - ``id_p_ref``, ``iq_p_ref``, ``id_n_ref``, ``iq_n_ref`` of imb_outer
     - cut steps 10 to 13, 17 to 20, 24, 25, 70, 72, 156, 158 and steps
       107, 109, 111 and 113, only while ``host_ref_r`` is 0
     - ``ref_cur_valid``

imb_sync exports the sequences in alpha-beta at its step 45
(``SYNC_STEP_EXPORT_VAB``), v+dq at its step 49 and v-dq at its step 53.
imb_mod writes VLIM at its step 13. Elaboration checks in imb_cc fail if a
damping, preset or feedforward step reads them fewer than three steps
later. The cut reads them at the apex, long after the previous frame wrote
them and before the next F clears their valid bits.

The damping term is valid from F+108. imb_mod reads it at its steps 182, 265
and 269, and its elaboration check (``CC_STEP_EXPORT_DAMP`` at least three
steps before those) still holds. imb_mod may read the anchor at any step of
the frame.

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
   * - ``A_EXT``
     - 8, 9
     - ``vn_d``, ``vn_q``
   * - ``A_EXT``
     - 10
     - ``sin_cur`` in Q12.20, that is ``sin_cur`` sign-extended and shifted
       left by 4 bits (exact)
   * - ``A_EXT``
     - 11 to 14
     - References id+, iq+, id-, iq-: bank words 19, 20, 23 and 24 when
       ``host_ref_r`` is 1, otherwise ``id_p_ref``, ``iq_p_ref``,
       ``id_n_ref`` and ``iq_n_ref`` of ``i_outer_exp``
   * - ``A_EXT``
     - 15, 16
     - ``dv_d_cur`` and ``dv_q_cur`` when ``run_last_r`` is 1, otherwise 0
   * - ``A_EXT``
     - 17 to 20
     - ``vp_alpha``, ``vp_beta``, ``vn_alpha``, ``vn_beta``
   * - ``A_EXT``
     - 21
     - ``i_vlim``
   * - ``A_EXT``
     - 22
     - ``i_imax``
   * - ``A_EXT``
     - 23
     - Result of the helper, zero-extended from 26 bits
   * - ``A_EXT``
     - 24
     - ``vn_mag`` of ``i_sync_exp``
   * - ``A_EXT``
     - 25
     - ``damp_share`` of ``i_mod_exp``
   * - ``B_EXT``
     - 0
     - ``i_frame.norm.mant`` (always below 2^17, so positive)
   * - ``B_EXT``
     - 1, 2
     - ``cos_cur``, ``sin_cur`` (Q2.16)
   * - ``B_EXT``
     - 3
     - ``omega_cur`` rounded to Q3.14 (below)
   * - ``B_EXT``
     - 4
     - The negation of ``B_EXT`` 3, saturated to 2^17 - 1
   * - ``B_EXT``
     - 5
     - Keep gain: 16384 (1.0 in Q3.14) when ``run_r`` is 1, otherwise 0
   * - ``B_EXT``
     - 6
     - Move gain: ``k_ff_last_r - k_ff`` when ``run_r`` and ``k_ff_seen_r``
       are 1, 0 when ``run_r`` is 1 and ``k_ff_seen_r`` is 0, and
       ``16384 - k_ff`` when ``run_r`` is 0, each saturated to
       [-2^17, 2^17 - 1]
   * - ``B_EXT``
     - 7
     - The negation of ``sin_cur`` (never saturates, because ``sin_cur`` is at
       least -1.0)
   * - ``B_EXT``
     - 8, 9
     - The negation of bits 17:0 of ``r_ss`` and of ``x_g``, saturated to
       2^17 - 1
   * - ``B_EXT``
     - 10
     - Bits 17:0 of the helper result, the quotient of the last divide
       (65536 is 1.0)
   * - ``B_EXT``
     - 11
     - ``B_EXT`` 10 minus 65536
   * - ``B_EXT``
     - 12
     - One minus the lag gain in Q1.17 (131072 minus ``k_cut_lag``,
       saturated to 2^17 - 1) while ``run_r`` and either ``volt_cut_r`` or
       ``lag_r`` are set, otherwise 0
   * - ``B_EXT``
     - 13
     - The negation of bits 17:0 of ``r_g``, saturated to 2^17 - 1
   * - ``shift_ext``
     - 
     - ``i_frame.norm.shift``
   * - limit pair 1
     - 
     - (``~int_max``, ``int_max``)
   * - limit pair 2
     - 
     - (``~out_max``, ``out_max``)
   * - limit pair 3
     - 
     - (0, 2^31 - 1), which keeps a result at 0 or above
   * - limit pair 4
     - 
     - (``i_vlim`` - 2^15, ``i_vlim``), the band of the link hold, 2^-5 pu
       below VLIM
   * - condition 0
     - 
     - ``run_r``
   * - condition 1
     - 
     - ``run_r`` and not (S and f0 = f2)
   * - condition 2
     - 
     - ``run_r`` and not (S and f1 = f3)
   * - condition 3
     - 
     - ``run_r`` and not B and not (S and f4 = f6)
   * - condition 4
     - 
     - ``run_r`` and not B and not (S and f5 = f7)
   * - condition 5
     - 
     - ``k_ff_seen_r`` (a tick has ended since reset)
   * - condition 6
     - 
     - ``k_ff_seen_r`` and not ``run_r`` (the gates were off in the last
       tick)
   * - condition 7
     - 
     - ``volt_cut_r`` or a lag product (r25 or r26) above 2^20 in
       magnitude, that is 2^-7 pu

Limit pairs 0 and 5 to 15 are zero. S is ``sat_cur``
and B is ``backstop_cur``, each taken only when ``run_last_r`` is 1.

The side logic keeps the following state. All of it resets to 0. In the
cut, ``run_r`` is still the run state of the previous frame.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
     - Loaded
   * - ``run_r``
     - ``i_run``
     - at F
   * - ``run_last_r``
     - ``run_r`` of the tick before
     - at F
   * - ``host_ref_r``
     - ``i_host_ref``
     - at the apex
   * - ``cut_run_r``
     - The engine runs the cut table
     - set at the apex, cleared at F
   * - ``k_ff_last_r``
     - Bits 17:0 of bank word 15 (``k_ff``) of the tick that just ended
     - in the clock of ``o_done``
   * - ``k_ff_seen_r``
     - 1 once a tick has ended since reset
     - in the clock of ``o_done``
   * - ``volt_cut_r``
     - The quotient of the voltage limit is below 1.0 (the voltage cut acts)
     - in the read clock of cut step 71, cleared at the apex
   * - ``lag_r``
     - Condition 7, for the next cut
     - in the read clock of cut step 84
   * - ``cut_ilim_r``
     - ``volt_cut_r`` and the quotient of the current limit below 1.0
     - in the read clock of cut step 144, cleared at the apex
   * - ``cut_valid_r``
     - Valid bit of the cut
     - set in the clock after cut step 159 writes, cleared at the apex
   * - ``anchor_valid_r``
     - Valid bit of the anchor
     - set in the clock after cut step 160 writes, cleared at the apex
   * - helper
     - Root and divide state of ``u_help`` (``imb_outer_divsqrt``)
     - at the helper steps

The B operand of omega is ``floor((omega_cur + 32) / 64)``, saturated to
[-2^17, 2^17 - 1]. This is the same rounding as ``B_REG`` but to 14
fractional bits, so omega keeps the precision of a Q3.14 coefficient.

The low limit of each pair is the bitwise inverse of the bank word, which is
the negated word minus one LSB (2^-20 pu). This saves a 32-bit negator per
pair. Both limit words must be non-negative.

Controller
----------

In real numbers, with the bank values as read in doc/regs_cc.rst, one tick
computes the following, in this order. Values marked (k-1) are the register
contents left by the previous tick.

#. Calibration of every channel c: ``n_c = raw_c * mant / 2^shift``,
   ``i_c = (n_c - ofs_c) * gain_c``. ``n_c`` is kept in r0 to r5 and drives
   ``o_norm``.
#. Clarke of the grid current: ``alpha = (2 a - b - c) / 3``,
   ``beta = (b - c) / sqrt 3``, with the coefficients 87381, -43691 and
   +-75674 at shift 17.
#. Double angle: ``s2 = 2 sin cos`` and ``c2 = 1 - 2 sin^2``, kept as
   ``s2``, ``-c2`` and ``-s2`` in Q2.30 so that ``B_REG`` reads them as Q2.16.
#. Park of the grid current with the predicted angle, in the positive frame
   ``id+ = alpha cos + beta sin``, ``iq+ = beta cos - alpha sin``, and in the
   negative frame, which turns at -theta, ``id- = alpha cos - beta sin``,
   ``iq- = alpha sin + beta cos``.
#. DDSRF decoupling with the filtered currents ``fd+``, ``fq+``, ``fd-``,
   ``fq-`` (k-1):

   * ``id+ = id+ - c2 fd- - s2 fq-``
   * ``iq+ = iq+ + s2 fd- - c2 fq-``
   * ``id- = id- - c2 fd+ + s2 fq+``
   * ``iq- = iq- - s2 fd+ - c2 fq+``

#. Damping, in alpha and beta:

   * ``damp_alpha = k_d * (ig_alpha - ic_alpha - c_f * omega * (vp_beta - vn_beta))``
   * ``damp_beta = k_d * (ig_beta - ic_beta + c_f * omega * (vp_alpha - vn_alpha))``

   The Clarke transform of the converter current is folded into these sums
   with the coefficients -87381, 43691 and +-75674 at shift 17, and
   ``omega * (v+ - v-)`` is formed first, at shift 14, with omega(k-1) and
   the sequences of imb_sync of this tick. imb_sync exports the sequences in
   alpha-beta as its DSOGI forms them, so no rotation back from dq is
   needed. ``ig - ic`` is minus the capacitor current, and
   ``c_f * j omega (v+ - v-)`` is the capacitor current at the fundamental,
   because the positive sequence turns at +omega and the negative sequence
   at -omega. The sum is therefore minus the capacitor current without its
   fundamental, and imb_mod adds ``k_d`` times it to the voltage reference.
#. Errors: ``e = ref - i`` on each of the four axes with the decoupled
   currents of this tick. Flags f0, f1, f4 and f5 store the signs of ed+,
   eq+, ed- and eq-. The negative frame also forms ``pd- = ref_d- - fd-`` and
   ``pq- = ref_q- - fq-`` with the filtered currents (k-1) for its
   proportional term.
#. Preset or move: while ``run_r`` is low, every integrator is set to
   ``clamp((1 - k_ff) * v, int_max)``, where v is the v-dq component of its
   own axis and sequence (``vp_d`` for xd+, ``vn_q`` for xq-). While
   ``run_r`` is high it becomes ``clamp(x + (k_ff_last - k_ff) * v,
   int_max)``, which changes it only in the first tick after a commit that
   changed ``k_ff``.
#. Positive integrators, when the condition of their axis holds:
   ``xd+ = clamp(xd+ + ki_ts * ed+ + k_track * dv_d, int_max)`` and
   ``xq+ = clamp(xq+ + ki_ts * eq+ + k_track * dv_q, int_max)``. Otherwise
   they keep the value of the previous step.
#. Negative integrators, when the condition of their axis holds:
   ``x = clamp(x + ki_ts_n * e, int_max)``. Otherwise they keep the value of
   the previous step.
#. Positive outputs: ``vd+ = clamp(kp * ed+ + xd+ + k_ff * vp_d - x_dec *
   omega * iq+, out_max)`` and ``vq+ = clamp(kp * eq+ + xq+ + k_ff * vp_q +
   x_dec * omega * id+, out_max)``. Flags f2 and f3 store their signs.
#. Negative bases: ``bd- = clamp(xd- + k_ff * vn_d + x_dec * omega * fq-,
   out_max)`` and ``bq- = clamp(xq- + k_ff * vn_q - x_dec * omega * fd-,
   out_max)``, exported as ``vbase_nd`` and ``vbase_nq``.
#. Negative outputs: ``vd- = clamp(kp_n * pd- + xd- + k_ff * vn_d + x_dec *
   omega * fq-, out_max)`` and ``vq- = clamp(kp_n * pq- + xq- + k_ff * vn_q -
   x_dec * omega * fd-, out_max)``. Flags f6 and f7 store their signs.
#. DDSRF filters: ``f = k_lpf_keep * f + k_lpf * i`` for each of the four
   decoupled currents, so fd+, fq+, fd- and fq- follow id+, iq+, id- and iq-.
   They run at the end of the tick, after the last read of each filter.

The base and the output of one axis are one accumulation. The base is
written with the output clamp before the product of ``kp_n`` is added, so
before either clamp the two differ by exactly the rounded product
``kp_n * p-``. The base is clamped on its own, so it is not the clamped
output minus the proportional term. For example, with ``out_max`` 0.3, a
base of 0.6 and ``kp_n * pd-`` of -0.5, ``vbase_nd`` is 0.3 and ``vref_nd``
is 0.1.

The integrator is updated before the output, so the output of tick k already
contains ``ki_ts * e(k)``. The decoupling assumes that the grid current flows
from the converter into the grid and that the dq frame turns with positive
theta, so the converter voltage is ``v = vg + L di/dt + j omega L i``. The
negative frame turns at -omega, so its cross-coupling terms have the
opposite signs.

The proportional and cross-coupling terms of the negative frame work on the
filtered currents of the previous tick, while its integrators and the whole
positive frame work on the decoupled currents of this tick. This is on
purpose. The decoupling subtracts the filtered negative sequence from the
positive frame, and with ``kp_n`` equal to ``kp`` the proportional and
cross-coupling terms of the negative frame add back exactly that part. In
alpha-beta the fast part of both controllers together is then ``kp`` times
the grid current, as with a single controller, and a current step keeps the
response of the positive-sequence tuning. If the negative proportional term
took the decoupled currents, the fast part would be twice ``kp`` until the
filters settle (about 3 / ``k_lpf`` ticks), and by the per-unit calculation
below a 0.5 pu step at SCR 6 would reach only about 60 % in 27 ticks instead
of about 85 %. In the top-level overshoot test the 0.5 pu step at SCR 6
reaches 90 % after 2.6 ms with 0.67 % overshoot. The integrators take the
decoupled currents because an integrator fed from the filter overshoots by
the filter lag.

Feasible reference
~~~~~~~~~~~~~~~~~~

The positive-sequence references are made feasible before the PI, so that
the vector limit of imb_mod acts only in transients. The rule is formed on
the source voltage behind a programmable grid impedance, not on the filter
voltage, because a rule on the filter voltage feeds back on itself in a
weak grid: the cut current moves v+dq by the grid impedance times its
change. The cut runs from the apex on quantities of the previous tick and
on the references of this tick. In real numbers, with i* the positive
references in use, i-* the negative ones, v+ and f+ the v+dq and the
filtered positive-sequence grid current (the DDSRF state fd+, fq+) of the
previous tick, Z_g = ``r_g`` + j ``x_g`` and Z = Z_f + Z_g with Z_f =
``r_ss`` + j ``x_dec``:

#. The negative-sequence filter follows ``|v-dq|``, the magnitude of v-
   that imb_sync formed in the previous tick. It is ``n = n + k_vn_lpf
   (|v-dq| - n)`` while the gates were on in the previous tick, and
   ``n = |v-dq|`` after a tick with the gates off. The filter must not carry
   the |v-dq| of the PLL lock into the gate enable, because that share cuts
   a zero reference towards absorbing before the gates are on. VLIM' of a
   cut after a tick with the gates off still takes the filtered value,
   because the filter is loaded after VLIM' is formed (cut step 62).
#. The link hold follows VLIM, the linear range that imb_mod formed in the
   previous tick. While the gates were on in the previous tick it is
   ``h = min(VLIM, max(h + 2^-14, VLIM - 2^-5))``, so it falls at once,
   follows a rise at once up to 2^-5 pu below VLIM and rises through that
   band by 2^-14 pu per tick. After a tick with the gates off it is
   ``h = VLIM``.
#. The damping filter follows the damping share ``s_d`` that imb_mod took
   in the previous tick. It is ``d = d + k_damp_lpf (s_d - d)`` while the
   gates were on, and 0 after a tick with the gates off.
#. ``VLIM' = max(0, h - n - d - v_margin)``.
#. ``v_s = v+ - Z_g f+``, the source voltage.
#. ``v* = v_s + Z i*``, the steady-state converter voltage of the
   references.
#. The target is ``t = s i* + (s - 1) Y v_s`` with ``s = min(1, VLIM' /
   |v*|)`` and Y = 1 / Z. This is ``(s v* - v_s) / Z``, the current of the
   voltage scaled radially onto VLIM', and it equals i* exactly when
   ``|v*|`` is at most VLIM'.
#. The lag moves the reference in use, u, towards the target. When the
   gates were on in the previous tick and the voltage cut acts (s below 1)
   or the lag of the last cut was set, ``i_f = u + k_cut_lag (t - u)``.
   The lag stays set while the cut acts or while ``t - i_f`` exceeds 2^-7
   pu on either axis. A cut in which the voltage cut does not act and
   ``t - i_f`` is within 2^-7 pu on both axes ends the return with
   ``i_f = t`` at once. Otherwise ``i_f = t``, which is also the case in
   every cut after a tick with the gates off.
#. ``I_lim = max(0, IMAX - |i-*| + 2^-13)``, with ``IMAX`` the word of the
   active outer bank, also under host references, and a rounding allowance
   of 2^-13 pu (below).
#. ``k = min(1, I_lim / |i_f|)``, and the reference in use becomes
   ``u = k i_f``. The positive errors of the frame are formed from it, and
   it is kept for the lag of the next cut.
#. ``cut_d = ud - id*`` and ``cut_q = uq - iq*`` are exported, and so is
   the anchor ``v_a = v_s + Z u``, the steady-state converter voltage of the
   reference in use, for the vector limit of imb_mod.

With Z_g equal to the grid impedance, v_s does not move with the cut
current and the rule needs no relaxation. With Z_g at its reset value of 0
the rule is the filter-voltage form, and the lag makes it converge. The lag
also covers the DSOGI delay of v+dq, which lags the capacitor voltage by
tens of ticks.

The band of the hold lies above the 100 Hz ripple of VLIM on an unbalanced
grid, about 0.025 pu peak to peak, so the ripple does not reach the
reference, while a link that recovers after a sag is followed within one
tick up to the band. Both filters are slow on purpose. A damping share
taken at once puts the LC transient of a sag onset or of a gate enable,
0.27 to 0.8 pu, into VLIM' and cuts the reference for no reason, and the
negative-sequence share of imb_mod falls too late after a sag clears.
imb_mod still exports ``vn_share``, but the cut does not use it.

The admittance is formed in the cut from ``r_ss``, ``x_dec``, ``r_g`` and
``x_g``, so a commit that changes Z_g alone gives the right admittance in
the first cut after the swap. Cut steps 0 to 6 form ``|Z|^2`` from the
sums R = ``r_ss + r_g`` and X = ``x_dec + x_g``, and the helper divides
2^-8 pu^2 by it. The quotient q (65536 is 1.0) is 2^-8 / ``|Z|^2`` and is
kept at cut step 26. ``Y v_s`` is then ``conj(Z) v_s q 2^8``. The legal
range of ``|Z|`` is 1/16 pu to 5.6 pu, with R and X each in [-8, 8) pu.
Over that range the quotient keeps a relative resolution of ``2^-8 /
(|Z|^2 q)``, which is 7.7e-5 with the reset bank, 8.6e-4 at ``|Z|`` of
0.47 pu (SCR 3) and 0.12 at 5.6 pu. Outside it the cut saturates and no
longer meets the law. Below 1/16 pu the quotient saturates at 1.0, and from
``|Z|^2`` of 32 up, r8 saturates at 2^31 - 1, so Y Z exceeds 1. The unit
and the integer model still agree bit for bit there. A wider r8 would buy
nothing, because at 5.6 pu the quotient is only 8 and its resolution is
already coarse.

Both limits act only when they are exceeded strictly. The current bound
applies whether or not the voltage cut acted, so a host reference above
``IMAX - |I-|`` is cut as well. ``cut_ilim`` is set only in a cut in which
both limits acted. The two limits then leave no common point on the line
of the radial cut, the current limit wins, and the vector limit of imb_mod
does the rest. ``cut_d_act`` and ``cut_q_act`` are set when the exported
cut of their axis is not zero. Every step of the cut runs whatever the run
state, so the hold follows the link and the filter of ``|v-dq|`` the grid
while the gates are off.
The lag does not act after a tick with the gates off, so the reference in
use at the gate enable is the cut of the references of that tick. Otherwise
a reference that was in use while the stage was stopped (for example an
import that the DC-link loop of imb_outer asked for) would still be
followed for tens of ticks after the enable, and the start would draw that
current.

The link hold resets to 2^31 - 1 and is first written in the cut after the
first frame since reset, so that cut takes VLIM at once, whatever the run
state. The other states of the cut reset to 0.

VLIM' must not exceed VLIM+, the range that imb_mod leaves to the positive
sequence in the tick of the cut, by more than the lag of the filters. The
assertion ``a_vlim_cut_reachable`` checks every cut made after the first
tick since reset at the apex that ends its tick, with the gates on or off.
With VLIM, ``vlim_pos``, ``vn_share`` (s_n) and ``damp_share`` (s_d) of
the tick of the cut and h, n and d as the cut formed them, it requires::

    VLIM' <= vlim_pos + max(0, h - VLIM) + max(0, s_n - n) + max(0, s_d - d)

in integer Q12.20. The first term allows the fall of the link within one
tick, and the other two the lag of the filters behind the shares. In a
steady balanced state all three are 0 and VLIM' is ``vlim_pos -
v_margin``. With ``v_margin`` at 0 or above, the rule above meets the
assertion by construction, also after a stopped tick, in which d is 0.

The magnitudes, the admittance and the two quotients come from a
shift-subtract root and divide helper (an instance of
``imb_outer_divsqrt``) that the side logic starts at fixed cut steps. A
root takes 26 clocks and gives ``floor(sqrt(R * 2^20))``, and a divide
takes 16 clocks and gives ``floor(N * 65536 / D)``, or exactly 65536 when N
is at least D. Each operation starts in the read clock of its step, with
its operand read from the register file in that clock, and its result is
held from the clock after it ends until the next operation starts. A
divide takes its denominator from the result of the root before it, except
the admittance divide, which takes it from r8.

.. _cc-helper:

==========  =========  ======================================  ==========================================
Start step  Operation  Operand                                 Result read at
==========  =========  ======================================  ==========================================
9           divide     D = r8, N = 2^18                        cut step 26 as ``ext 10``
26          root       R = r11, square of v*                   the divide at cut step 53
53          divide     N = r11, VLIM'                          cut steps 70 to 73 as ``ext 10`` and ``ext 11``
73          root       R = r16, 2^8 times the square of I-     cut step 100, into ``IMAX - |I-|``
100         root       R = r11, square of i_f                  the divide at cut step 127
127         divide     N = r6, ``IMAX - |I-|``                 cut steps 144 and 145 as ``ext 10``
==========  =========  ======================================  ==========================================

The start steps are steps of the cut table. r8 holds ``|Z|^2`` times
2^26, so N = 2^18 is 2^-8 pu^2 in the same scale. The squares are formed on
the engine with the ``B_REG`` operand, so each factor is rounded to 13
fractional bits before the product. The quotient has 16 fractional bits,
so ``(s - 1) Y v_s`` carries an error of up to ``|i* + Y v_s|`` times about
10^-4, and ``k`` an error of up to ``|i_f|`` times 2^-16. A cut that does
not act leaves the voltage quotient at 65536 and the lag gain operand at 0,
and the steps then copy the references exactly.

The side logic takes the voltage flag from the quotient in the read clock
of cut step 71, sets the lag flag in the read clock of cut step 84 from
condition 7, and takes ``cut_ilim`` from the voltage flag and the second
quotient in the read clock of cut step 144. Cut steps 82 and 84 write the
lagged reference only under condition 7, so the return ends with the
target itself. The voltage flag and ``cut_ilim`` are cleared at the apex,
and the lag flag is kept for the next cut and reset to 0. ``cut_d`` and
``cut_q`` are r45 and r46, written at cut steps 157 and 159, and
``cut_valid`` is set in the clock after cut step 159 writes, A+163. The
reference in use is kept in r47 and r48 at cut steps 144 and 145, and the
anchor in r42 and r43, valid from A+164.

Anti-windup
~~~~~~~~~~~

imb_mod takes the damping term and the negative-sequence vector from its
linear range first and limits the positive-sequence vector to the rest,
towards the anchor that the cut exports. A radial limit of the total vector
stays as a backstop. For the tick after, it reports the applied minus the requested
positive-frame voltage on each axis (``dv_d_cur``, ``dv_q_cur``, Q12.20, 0
when nothing was cut), whether the radial backstop acted (``backstop_cur``)
and whether a compare value saturated at the carrier (``sat_cur``). Only
these count as the applied limit. The zero-sequence clamp changes no line
voltage and is not reported.

Each positive-frame integrator adds ``k_track`` times the difference of its
own axis, so under the limit the request is drawn back towards the voltage
that was applied, axis by axis, and the point that imb_mod chose is kept. The
negative-frame integrators get no tracking term. The positive-sequence limit
leaves the negative vector as requested, so they keep integrating while the
positive frame is at its limit, and they hold only in a tick after the
radial backstop acted, when the negative vector itself was cut. The
integrator clamp bounds the state in every case.

``k_track`` is bank word 27 in Q3.14 (bits 17:0, 2^-14 per LSB). Its reset
value is 0x10, 0.000977 (2^-10) per tick, which is ``ki_ts / kp`` of the
reset bank and makes the tracking time constant equal to the integral time.
Under a steady limit each integrator then settles where ``ki_ts * e`` and the
tracking term cancel, which leaves the request above the applied voltage by
the proportional term ``kp * e``. Values between 0 and 1 are useful. At 1 the
integrator takes up the whole difference in one tick, above 1 it
overcorrects, and a negative value winds the integrator up. The format
covers [-8, 8) and resolves 6.1e-5, so the reset value has five significant
bits.

Keep ``k_track`` at ``ki_ts / kp`` when you raise ``ki_ts``. With
``ki_ts`` raised 16 times and ``k_track`` at its reset value, a 1 pu step of
the active-current reference at the vector limit winds xd+ to ``int_max`` in
about 110 ticks, and id+ then overshoots to 1.57 pu (tick log of the first form of ``make
test-top_kff_commit``). A larger ``k_track`` with the reset ``ki_ts`` does
not help, because it pulls the integrator far below its steady value while
``kp * e`` is large, and the current then lags its reference for about one
integral time after the limit clears. On the loop model, ``k_track`` of
2^-9 or more raises the tracking error of the overmodulation case from
0.010 pu to 0.19 pu and more, where 0.1 pu is allowed (doc/tuning.rst,
Search).

The compare backstop clips a phase voltage, which cuts both sequences in a
way that imb_mod cannot report per axis, so it acts through the
conditional-integration rule on all four axes. In a tick after ``sat_cur``,
an axis whose error has the sign of its previous output keeps its
integrator, and an axis whose error opposes it integrates, which moves the
output back towards the linear range. This is the one case in which the
negative frame holds without the radial backstop. The compare backstop does
not act while the vector limit and the zero-sequence clamp of imb_mod work,
so it does not bring back the frozen negative frame of a long positive
limit. A held positive axis skips
its tracking term in that tick as well. The preset and the ``k_ff`` move
below are separate writes and are never held.

The modulator feedback describes the previous tick. It is taken only when
that tick ran (``run_last_r``), so the first tick after the gates are
enabled sees no difference, no backstop and no saturation.

The output clamp is a backstop for a wrong bank and must be set wider than
the range of imb_mod, because the differences do not include it.

Negative-sequence performance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following bounds are the targets for the reset bank at SCR 6 and the
figures that the top-level tests check. They come from a per-unit
calculation of the loop (L filter and Thevenin grid, one tick of delay,
ideal synchronisation) with a margin of two on the calculated value.
``make test-top_nseq_step``, ``make test-top_nseq_zero``, ``make
test-top_nseq_recover`` and the phase-jump tests with ``K_NEG`` 0 (``make
test-top_jump_a3b7_k0``, ``make test-top_jump_a1_k0``) check them at the top
level.

.. list-table::
   :header-rows: 1

   * - Case
     - Bound
   * - Unbalanced sag with a phase jump of 20 degrees or more (for example
       phase a to 0.3 pu and b to 0.7 pu with 30 degrees), zero
       negative-sequence reference
     - ``|I-|`` averaged over the two grid cycles that start 40 ms after the
       onset is at most 0.08 pu, and over the two cycles that start 100 ms
       after the onset at most 0.04 pu
   * - Negative-sequence reference step of 0.2 pu on a balanced grid
     - The error is within 35 % of the step 25 ticks after the step and
       within 25 % of it 320 ticks (20 ms) after the step, averaged over one
       grid cycle

The proportional term removes most of the negative-sequence current within
a few ticks, and the rest is left to ``ki_ts_n``, whose time constant with
the reset gains is about 52 ms. The negative-sequence decoupling runs on the
filtered currents, so a reference step keeps an error of about a quarter of
the step until the filters settle after about 10 ms.

Reference source
~~~~~~~~~~~~~~~~

The references come from the current copy of imb_outer while
``OUTER_MODE.HOST_REF`` is 0, its reset value. Setting it to 1 selects bank
words 19, 20, 23 and 24 for commissioning. The choice is sampled at the
apex, so a change takes effect in the next tick and never within one, and
the cut and both controllers of a tick use the same references.

Gate enable
~~~~~~~~~~~

While the gates are disabled or tripped (``run`` low at F), every tick sets
each integrator to ``clamp((1 - k_ff) * v, int_max)``, the part of its own
sequence's grid voltage that the feedforward does not carry. The output of
such a tick is therefore the grid voltage plus ``kp * e`` and the decoupling
term. In the first tick with ``run`` high the integrators start from the
preset of the tick before and integrate the error of this tick, and no
tracking term or hold applies, because the feedback of a stopped tick is not
taken. The first applied voltage is the grid voltage, and the stage draws no
inrush at a start or a restart. Note that the preset uses v-dq of the tick
before, so the first request differs from the grid voltage of its own tick
by ``(1 - k_ff)`` times the change of v-dq over one tick.

The preset also keeps the integrators from winding up on the capacitor
current, which is all that flows while the gates are off. A change of
``i_run`` after F takes effect in the next tick. The DDSRF filters run
whatever the run state.

Gain change
~~~~~~~~~~~

imb_regs copies a committed bank in the clock of an apex, and F follows the
apex by 1.5 R modulator bits and a few clocks, so the first tick after a
swap is the one whose F follows that apex. It is also the first tick that
computes with the new bank. ``k_ff_last_r`` is loaded with ``k_ff`` in the
clock of ``o_done`` and therefore still holds the gain of the tick before.
In the first tick after a swap that changed ``k_ff``, steps 102 to 106 and 117
to 120 move every integrator by ``(k_ff_last - k_ff) * v`` before it
integrates. The request of the tick is then the request with the old gain,
up to the rounding of the two products (one LSB each), and the applied
voltage does not step. From the next tick on, the move is 0.

.. list-table::
   :header-rows: 1

   * - Case
     - Integrators in the first tick after the swap
   * - ``run`` high, ``k_ff`` changed
     - Moved by ``(old - new) * v``, whatever the integrator conditions, then
       integrated as usual
   * - ``run`` low (trip or gates off), ``k_ff`` changed
     - Preset to ``(1 - new) * v``. The old gain is not used.
   * - ``run`` rises in the first tick after the swap
     - The preset of the tick before used the old gain and the move brings
       it to ``(1 - new) * v``
   * - Two swaps with no tick between (no frame)
     - Moved from the gain of the last tick that ended
   * - First tick after reset
     - Not moved (``k_ff_seen_r`` is 0)

A change of any other gain is not compensated. A change of ``k_d`` leaves the
fundamental of the applied voltage as it was, because the damping term
carries no fundamental as long as ``c_f`` matches the filter capacitor.

Arithmetic
----------

The engine rounds each product half up at its own shift and saturates the
sum as doc/engine.rst describes. The two schedules below are the complete
definition of the unit's arithmetic. Operand columns use ``rN`` for register
N, ``ext N`` for an ``A_EXT`` or ``B_EXT`` input, ``bank N`` for bank word N
(all 32 bits as A, bits 17:0 as B), ``reg rN`` for the ``B_REG`` operand of
register N, ``one`` for ``A_ONE`` and ``imm V`` for the immediate. ``frame``
as shift means ``shift_ext``. ``cN = V`` is a predicate on unit condition N,
so predicate index 8+N. ``sign fN`` stores the sign of the written value in
engine flag N.

Multiplying by ``imm 65536`` or ``imm -65536`` at shift 16 copies or negates
a word exactly, and a start step on ``one`` times ``imm 0`` writes zero. The
double-angle steps 43 to 45 multiply the Q12.20 sine by a Q2.16 operand at
shift 5, which gives twice the product in Q2.30, and step 45 adds
``one * imm -65536`` at shift 6, which is -1.0 in Q2.30. A register times
``ext 5`` at shift 14 is an exact copy of the register while ``run_r`` is
high and 0 while it is low, so steps 102, 103, 105, 106 and 117 to 120
either preset or move the integrators with no predicate. Steps 127 and 131 write
the negative bases in the middle of an accumulation, which the next step
continues from the unclamped sum. The frame table keeps the step numbers
that its exports had before the cut moved to the apex, so the rows that the
cut left are bubbles.

.. _cc-schedule:

=======  =====  =======  ==========  =====  ====  =====  =========  =======  ===========================
Step     Op     A        B           Shift  Dest  Clamp  Predicate  Flag     Result
=======  =====  =======  ==========  =====  ====  =====  =========  =======  ===========================
0-5      nop    -        -           -      -     -      -          -        -
6        start  ext 0    ext 0       frame  r0    -      -          -        iga normalised
7        add    bank 0   imm -65536  16     r6    -      -          -        iga minus offset
8-11     nop    -        -           -      -     -      -          -        -
12       start  ext 1    ext 0       frame  r1    -      -          -        igb normalised
13       add    bank 2   imm -65536  16     r7    -      -          -        igb minus offset
14       start  ext 2    ext 0       frame  r2    -      -          -        igc normalised
15       add    bank 4   imm -65536  16     r8    -      -          -        igc minus offset
16       start  ext 3    ext 0       frame  r3    -      -          -        ica normalised
17       add    bank 6   imm -65536  16     r9    -      -          -        ica minus offset
18       start  ext 4    ext 0       frame  r4    -      -          -        icb normalised
19       add    bank 8   imm -65536  16     r10   -      -          -        icb minus offset
20       start  ext 5    ext 0       frame  r5    -      -          -        icc normalised
21       add    bank 10  imm -65536  16     r11   -      -          -        icc minus offset
22-27    nop    -        -           -      -     -      -          -        -
28       start  r6       bank 1      14     r6    -      -          -        iga calibrated
29       start  r7       bank 3      14     r7    -      -          -        igb calibrated
30       start  r8       bank 5      14     r8    -      -          -        igc calibrated
31       start  r9       bank 7      14     r9    -      -          -        ica calibrated
32       start  r10      bank 9      14     r10   -      -          -        icb calibrated
33       start  r11      bank 11     14     r11   -      -          -        icc calibrated
34       start  r6       imm 87381   17     -     -      -          -        -
35       add    r7       imm -43691  17     -     -      -          -        -
36       add    r8       imm -43691  17     r12   -      -          -        ig alpha
37       start  r7       imm 75674   17     -     -      -          -        -
38       add    r8       imm -75674  17     r13   -      -          -        ig beta
39-42    nop    -        -           -      -     -      -          -        -
43       start  ext 10   ext 1       5      r16   -      -          -        sin 2 theta
44       start  ext 10   ext 2       5      -     -      -          -        -
45       add    one      imm -65536  6      r34   -      -          -        minus cos 2 theta
46       start  r12      ext 1       16     -     -      -          -        -
47       add    r13      ext 2       16     r17   -      -          -        id+ before decoupling
48       start  r16      imm -65536  16     r20   -      -          -        minus sin 2 theta
49       start  r13      ext 1       16     -     -      -          -        -
50       add    r12      ext 7       16     r18   -      -          -        iq+ before decoupling
51       start  r12      ext 1       16     -     -      -          -        -
52       add    r13      ext 7       16     r35   -      -          -        id- before decoupling
53       start  r12      ext 2       16     -     -      -          -        -
54       add    r13      ext 1       16     r36   -      -          -        iq- before decoupling
55       start  r17      imm 65536   16     -     -      -          -        -
56       add    r39      reg r34     16     -     -      -          -        -
57       add    r40      reg r20     16     r17   -      -          -        id+
58-61    nop    -        -           -      -     -      -          -        -
62       start  r18      imm 65536   16     -     -      -          -        -
63       add    r39      reg r16     16     -     -      -          -        -
64       add    r40      reg r34     16     r18   -      -          -        iq+
65       start  r35      imm 65536   16     -     -      -          -        -
66       add    r37      reg r34     16     -     -      -          -        -
67       add    r38      reg r16     16     r35   -      -          -        id-
68       start  r36      imm 65536   16     -     -      -          -        -
69       add    r37      reg r20     16     -     -      -          -        -
70       add    r38      reg r34     16     r36   -      -          -        iq-
71-74    nop    -        -           -      -     -      -          -        -
75       start  ext 18   ext 4       14     -     -      -          -        -
76       add    ext 20   ext 3       14     r14   -      -          -        omega (v-beta - v+beta)
77-78    nop    -        -           -      -     -      -          -        -
79       start  ext 17   ext 3       14     -     -      -          -        -
80       add    ext 19   ext 4       14     r15   -      -          -        omega (v+alpha - v-alpha)
81-86    nop    -        -           -      -     -      -          -        -
87       start  r12      imm 65536   16     -     -      -          -        -
88       add    r9       imm -87381  17     -     -      -          -        -
89       add    r10      imm 43691   17     -     -      -          -        -
90       add    r11      imm 43691   17     -     -      -          -        -
91       add    r14      bank 28     18     r19   -      -          -        sum for damping, alpha
92-96    nop    -        -           -      -     -      -          -        -
97       start  r13      imm 65536   16     -     -      -          -        -
98       add    r10      imm -75674  17     -     -      -          -        -
99       add    r11      imm 75674   17     -     -      -          -        -
100      add    r15      bank 28     18     r20   -      -          -        sum for damping, beta
101      start  r19      bank 16     14     r21   -      -          -        damping alpha
102      start  r28      ext 5       14     -     -      -          -        -
103      add    ext 6    ext 6       14     r28   1      -          -        xd+ preset or moved
104      start  r20      bank 16     14     r22   -      -          -        damping beta
105      start  r29      ext 5       14     -     -      -          -        -
106      add    ext 7    ext 6       14     r29   1      -          -        xq+ preset or moved
107      start  ext 13   imm 65536   16     -     -      -          -        -
108      add    r35      imm -65536  16     r9    -      -          sign f4  ed-
109      start  ext 14   imm 65536   16     -     -      -          -        -
110      add    r36      imm -65536  16     r10   -      -          sign f5  eq-
111      start  ext 13   imm 65536   16     -     -      -          -        -
112      add    r39      imm -65536  16     r6    -      -          -        ed- on filtered id-
113      start  ext 14   imm 65536   16     -     -      -          -        -
114      add    r40      imm -65536  16     r7    -      -          -        eq- on filtered iq-
115      start  r40      ext 3       14     r11   -      -          -        omega fq-
116      start  r39      ext 4       14     r16   -      -          -        minus omega fd-
117      start  r41      ext 5       14     -     -      -          -        -
118      add    ext 8    ext 6       14     r41   1      -          -        xd- preset or moved
119      start  r27      ext 5       14     -     -      -          -        -
120      add    ext 9    ext 6       14     r27   1      -          -        xq- preset or moved
121      start  r41      imm 65536   16     -     -      -          -        -
122      add    r9       bank 22     18     r41   1      c3 = 1     -        xd-
123      start  r27      imm 65536   16     -     -      -          -        -
124      add    r10      bank 22     18     r27   1      c4 = 1     -        xq-
125      start  r41      imm 65536   16     -     -      -          -        -
126      add    ext 8    bank 15     14     -     -      -          -        -
127      add    r11      bank 14     14     r12   2      -          -        base d-
128      add    r6       bank 21     14     r32   2      -          sign f6  vref d-
129      start  r27      imm 65536   16     -     -      -          -        -
130      add    ext 9    bank 15     14     -     -      -          -        -
131      add    r16      bank 14     14     r13   2      -          -        base q-
132      add    r7       bank 21     14     r33   2      -          sign f7  vref q-
133      start  r37      bank 26     17     -     -      -          -        -
134      add    r17      bank 25     17     r37   -      -          -        filtered id+
135      start  r38      bank 26     17     -     -      -          -        -
136      add    r18      bank 25     17     r38   -      -          -        filtered iq+
137      start  r39      bank 26     17     -     -      -          -        -
138      add    r35      bank 25     17     r39   -      -          -        filtered id-
139      start  r40      bank 26     17     -     -      -          -        -
140      add    r36      bank 25     17     r40   -      -          -        filtered iq-
141      start  r17      ext 3       14     r25   -      -          -        omega id+
142      start  r18      ext 4       14     r26   -      -          -        minus omega iq+
143-152  nop    -        -           -      -     -      -          -        -
153      start  r47      imm 65536   16     -     -      -          -        -
154      add    r17      imm -65536  16     r23   -      -          sign f0  ed+
155      start  r48      imm 65536   16     -     -      -          -        -
156      add    r18      imm -65536  16     r24   -      -          sign f1  eq+
157      start  r28      imm 65536   16     -     -      -          -        -
158      add    r23      bank 13     18     -     -      -          -        -
159      add    ext 15   bank 27     14     r28   1      c1 = 1     -        xd+
160      start  r29      imm 65536   16     -     -      -          -        -
161      add    r24      bank 13     18     -     -      -          -        -
162      add    ext 16   bank 27     14     r29   1      c2 = 1     -        xq+
163      start  r23      bank 12     14     -     -      -          -        -
164      add    r28      imm 65536   16     -     -      -          -        -
165      add    ext 6    bank 15     14     -     -      -          -        -
166      add    r26      bank 14     14     r30   2      -          sign f2  vref d+
167      start  r24      bank 12     14     -     -      -          -        -
168      add    r29      imm 65536   16     -     -      -          -        -
169      add    ext 7    bank 15     14     -     -      -          -        -
170      add    r25      bank 14     14     r31   2      -          sign f3  vref q+
=======  =====  =======  ==========  =====  ====  =====  =========  =======  ===========================


The cut keeps some values pre-scaled by 2^7 (Q5.27) so that ``B_REG``,
which takes bits 31:14 of a register, reads them with 13 fractional bits:
minus v* d and v* q (cut steps 13 and 20), the copies of the negative
references (cut steps 24 and 25), ``w = conj(Z) v_s`` (cut steps 54 and 58),
the target t (cut steps 71 and 73), the step of the lag (cut steps 75 and
77) and i_f (cut steps 82 and 84). Their squares are formed at shift 20,
except the square of the I- reference, which cut steps 27 and 28 form at
shift 12, 2^8 times larger, so that a small ``|I-|`` keeps 14 fractional
bits through its root, and cut step 100 takes back the factor 16 of the
root with ``imm -4096``. Cut steps 144 and 145 scale i_f back to Q12.20 at
shift 23, so r47 and
r48 hold the reference in use in Q12.20. The format covers [-16, 16) pu.
Cut steps 0 to 3 form R and X times 2^14 in the integer, so that ``B_REG``
reads the Q3.14 sums exactly, and cut step 26 keeps the quotient times
2^14 for the same reason. Cut steps 99 to 101 form ``IMAX - |I-|`` plus a
rounding allowance of 2^-13 pu (``one`` times 128 at shift 20), so that a
reference that imb_outer has already bounded by ``IMAX - |I-|`` is not cut
by the rounding of the two roots. Rows marked ``nop`` are bubbles, and
every bubble from cut step 88 to 143 waits for the helper.

.. _cc-cut-schedule:

========  =====  =======  ==========  =====  ====  =====  =========  =======  ===========================
Cut step  Op     A        B           Shift  Dest  Clamp  Predicate  Flag     Result
========  =====  =======  ==========  =====  ====  =====  =========  =======  ===========================
0         start  one      bank 31     6      -     -      -          -        -
1         add    one      bank 14     6      r6    -      -          -        X, times 2^8
2         start  one      bank 29     6      -     -      -          -        -
3         add    one      bank 30     6      r7    -      -          -        R, times 2^8
4         start  r6       reg r6      16     -     -      -          -        -
5         nop    -        -           -      -     -      -          -        -
6         add    r7       reg r7      16     r8    -      -          -        abs(Z) squared, times 2^26
7         start  ext 6    imm -65536  9      -     -      -          -        -
8         add    r37      bank 30     7      -     -      -          -        -
9         add    r38      ext 9       7      -     -      -          -        -
10        add    ext 11   ext 8       7      -     -      -          -        -
11        add    ext 11   ext 13      7      -     -      -          -        -
12        add    ext 12   bank 14     7      -     -      -          -        -
13        add    ext 12   bank 31     7      r9    -      -          -        minus v* d, x 2^7
14        start  ext 7    imm 65536   9      -     -      -          -        -
15        add    r38      ext 13      7      -     -      -          -        -
16        add    r37      ext 9       7      -     -      -          -        -
17        add    ext 12   bank 29     7      -     -      -          -        -
18        add    ext 12   bank 30     7      -     -      -          -        -
19        add    ext 11   bank 14     7      -     -      -          -        -
20        add    ext 11   bank 31     7      r10   -      -          -        v* q, x 2^7
21        start  r9       reg r9      20     -     -      -          -        -
22        nop    -        -           -      -     -      -          -        -
23        add    r10      reg r10     20     r11   -      -          -        square of v*
24        start  ext 13   imm 65536   9      r14   -      -          -        id- reference, x 2^7
25        start  ext 14   imm 65536   9      r15   -      -          -        iq- reference, x 2^7
26        start  one      ext 10      6      r19   -      -          -        admittance scale q, x 2^14
27        start  r14      reg r14     12     -     -      -          -        -
28        add    r15      reg r15     12     r16   -      -          -        square of I- reference, x 2^8
29        start  ext 6    imm -65536  16     -     -      -          -        -
30        add    r37      bank 30     14     -     -      -          -        -
31        add    r38      ext 9       14     r20   -      -          -        minus v_s d
32        start  ext 7    imm 65536   16     -     -      -          -        -
33        add    r38      ext 13      14     -     -      -          -        -
34        add    r37      ext 9       14     r34   -      -          -        v_s q
35        start  ext 24   imm 65536   16     -     -      -          -        -
36        add    r50      imm -65536  16     r9    -      -          -        |v-dq| minus its filter
37        start  r44      imm 65536   16     -     -      -          -        -
38        add    one      imm 64      20     r44   4      c5 = 1     -        link hold
39        start  ext 25   imm 65536   16     -     -      -          -        -
40        add    r49      imm -65536  16     r7    -      -          -        damping share minus its filter
41        start  r50      imm 65536   16     -     -      -          -        -
42        add    r9       bank 34     17     r50   -      -          -        filtered |v-dq|
43        start  ext 21   imm 65536   16     r44   -      c6 = 1     -        link hold, gates off
44        start  r49      imm 65536   16     -     -      -          -        -
45        add    r7       bank 33     17     r49   -      -          -        damping filter
46        start  one      imm 0       16     r49   -      c6 = 1     -        damping filter, gates off
47        start  r44      imm 65536   16     -     -      -          -        -
48        add    r50      imm -65536  16     -     -      -          -        -
49        add    r49      imm -65536  16     -     -      -          -        -
50        add    bank 32  imm -65536  16     r11   3      -          -        VLIM'
51        start  r20      ext 8       7      -     -      -          -        -
52        add    r20      ext 13      7      -     -      -          -        -
53        add    r34      bank 14     7      -     -      -          -        -
54        add    r34      bank 31     7      r6    -      -          -        w d, x 2^7
55        start  r34      bank 29     7      -     -      -          -        -
56        add    r34      bank 30     7      -     -      -          -        -
57        add    r20      bank 14     7      -     -      -          -        -
58        add    r20      bank 31     7      r7    -      -          -        w q, x 2^7
59        start  r6       reg r19     15     r8    -      -          -        Y v_s d
60        nop    -        -           -      -     -      -          -        -
61        start  r7       reg r19     15     r14   -      -          -        Y v_s q
62        start  ext 24   imm 65536   16     r50   -      c6 = 1     -        filtered |v-dq|, gates off
63-69     nop    -        -           -      -     -      -          -        -
70        start  ext 11   ext 10      9      -     -      -          -        -
71        add    r8       ext 11      9      r23   -      -          -        target id+, x 2^7
72        start  ext 12   ext 10      9      -     -      -          -        -
73        add    r14      ext 11      9      r24   -      -          -        target iq+, x 2^7
74        start  r23      imm 65536   16     -     -      -          -        -
75        add    r47      imm -65536  9      r25   -      -          -        step d
76        start  r24      imm 65536   16     -     -      -          -        -
77        add    r48      imm -65536  9      r26   -      -          -        step q
78        start  r25      ext 12      17     r25   -      -          -        lag d
79        nop    -        -           -      -     -      -          -        -
80        start  r26      ext 12      17     r26   -      -          -        lag q
81        start  r23      imm 65536   16     -     -      -          -        -
82        add    r25      imm -65536  16     r23   -      c7 = 1     -        feasible id+, x 2^7
83        start  r24      imm 65536   16     -     -      -          -        -
84        add    r26      imm -65536  16     r24   -      c7 = 1     -        feasible iq+, x 2^7
85        start  r23      reg r23     20     -     -      -          -        -
86        nop    -        -           -      -     -      -          -        -
87        add    r24      reg r24     20     r11   -      -          -        square of feasible current
88-98     nop    -        -           -      -     -      -          -        -
99        start  ext 22   imm 65536   16     -     -      -          -        -
100       add    ext 23   imm -4096   16     -     -      -          -        -
101       add    one      imm 128     20     r6    3      -          -        current limit
102-143   nop    -        -           -      -     -      -          -        -
144       start  r23      ext 10      23     r47   -      -          -        id+ reference in use
145       start  r24      ext 10      23     r48   -      -          -        iq+ reference in use
146       start  r20      imm 65536   16     -     -      -          -        -
147       add    r47      ext 8       14     -     -      -          -        -
148       add    r47      ext 13      14     -     -      -          -        -
149       add    r48      bank 14     14     -     -      -          -        -
150       add    r48      bank 31     14     r42   -      -          -        minus anchor d
151       start  r34      imm 65536   16     -     -      -          -        -
152       add    r48      bank 29     14     -     -      -          -        -
153       add    r48      bank 30     14     -     -      -          -        -
154       add    r47      bank 14     14     -     -      -          -        -
155       add    r47      bank 31     14     r43   -      -          -        anchor q
156       start  ext 11   imm -65536  16     -     -      -          -        -
157       add    r47      imm 65536   16     r45   -      -          -        cut d
158       start  ext 12   imm -65536  16     -     -      -          -        -
159       add    r48      imm 65536   16     r46   -      -          -        cut q
160       start  r42      imm -65536  16     r42   -      -          -        anchor d
========  =====  =======  ==========  =====  ====  =====  =========  =======  ===========================

The tables are the constants ``CC_TABLE`` and ``CC_CUT_TABLE`` in
rtl/pkg/imb_sched_cc.svh, and the cc test compares each with its table
here row by row.

Registers and flags
-------------------

Some registers hold a second value later in the tick, once the first is no
longer read. Their later uses are listed after the step number that writes
them.

.. list-table::
   :header-rows: 1

   * - Registers
     - Content
   * - r0 to r5
     - Normalised iga, igb, igc, ica, icb, icc
   * - r6 to r11
     - The same channels minus offset, then calibrated in place (pu). From
       step 108: ed-, eq- in r9 and r10, from step 112: pd- and pq- in r6 and
       r7, from step 115: omega fq- in r11. In the cut: X and R (cut steps 1
       and 3), ``|Z|^2`` (cut step 6), minus v* d and v* q (cut steps 13 and
       20), the square of v* (cut step 23), ``|v-dq|`` minus its filter (r9,
       cut step 36), the damping difference (r7, cut step 40), VLIM' (r11,
       cut step 50), w (r6, r7, cut steps 54 and 58), Y v_s d (r8, cut step
       59), the square of i_f (r11, cut step 87) and ``IMAX - |I-|`` (r6,
       cut step 101)
   * - r12, r13
     - Grid current alpha, beta. From steps 127 and 131: negative bases d-
       and q- (export)
   * - r14, r15
     - ``omega * (vn_beta - vp_beta)`` and ``omega * (vp_alpha - vn_alpha)``.
       In the cut: the copies of the negative references, x 2^7 (cut steps
       24 and 25), then Y v_s q in r14 (cut step 61)
   * - r16
     - sin 2 theta (Q2.30). From step 116: minus omega fd-. In the cut: the
       square of the I- reference (cut step 28)
   * - r17, r18
     - id+, iq+ (decoupled from step 57)
   * - r19, r20
     - From steps 91 and 100: sums for the damping, alpha and beta. From
       step 48 to step 68, r20 holds minus sin 2 theta (Q2.30). In the cut:
       the admittance scale (r19, cut step 26) and minus v_s d (r20, cut
       step 31)
   * - r21, r22
     - Damping term alpha, beta (export)
   * - r23, r24
     - Errors ed+, eq+ (steps 154 and 156). In the cut: the target t, x 2^7
       (cut steps 71 and 73), then i_f, x 2^7 (cut steps 82 and 84)
   * - r25, r26
     - omega id+ and minus omega iq+ (steps 141 and 142). In the cut: the
       step of the lag (cut steps 75 and 77), then the lag products (cut
       steps 78 and 80)
   * - r27
     - Integrator xq-
   * - r28, r29
     - Integrators xd+, xq+
   * - r30, r31
     - vref d+, q+ (export)
   * - r32, r33
     - vref d-, q- (export)
   * - r34
     - Minus cos 2 theta (Q2.30). In the cut: v_s q (cut step 34)
   * - r35, r36
     - id-, iq- (decoupled from step 67)
   * - r37 to r40
     - DDSRF filter states of id+, iq+, id-, iq-
   * - r41
     - Integrator xd-
   * - r42, r43
     - Anchor d and q (export, cut steps 160 and 155)
   * - r44
     - Link hold h (cut steps 38 and 43)
   * - r45, r46
     - Cut d and q (export, cut steps 157 and 159)
   * - r47, r48
     - Reference in use u (cut steps 144 and 145), kept for the lag of the
       next cut
   * - r49
     - Damping filter d (cut steps 45 and 46)
   * - r50
     - Filter n of ``|v-dq|`` (cut step 42)

The register file has 51 entries (``CC_N_REGS``). Every register resets to
0 except r44, the link hold, which resets to 2^31 - 1 (``CC_REG_RESET``).
The frame table writes every cut scratch register before it reads it, and
the cut writes none of the frame's exports, integrators or filters. The
engine flags are the signs of ed+ (f0), eq+ (f1), vref d+ (f2), vref q+
(f3), ed- (f4), eq- (f5), vref d- (f6) and vref q- (f7). The cut sets no
flag. Flags reset to 0 and keep their value between ticks, so in tick k the
compare-backstop rule compares the error of tick k with the output of tick
k-1.

Reset and the first tick
------------------------

After reset every register other than the link hold, every flag, valid bit
and side-logic register is 0, so the exports read as zero and not valid
until their steps run. A cut before the first frame after reset cuts
against a v+dq, a filtered current and a reference in use of zero and an
open link hold, so it cuts only by the current limit. The first tick after
reset computes from zero integrators and filter states, takes the previous
outputs as zero and positive, takes no modulator feedback because
``run_last_r`` is 0, and moves no integrator for a gain change. With
``run`` low it presets the integrators as in any stopped tick. An
``i_start`` or ``i_apex`` in the first clock after the reset ends is
accepted. A reset in the middle of a tick abandons it, and the engine and
the valid bits restart from their reset values.

Verification
------------

The cc test (``make test-cc``) runs imb_cc with its engine in a testbench
that drives an apex, the cut, and the frame 208 clocks later (the shortest
gap at OSR 32) in every tick. The testbench holds a floating-point model of
the cut and of both controllers and, in
the closed-loop cases, an inductive plant in alpha-beta with one tick of
transport delay and a stand-in for the limit of imb_mod (negative sequence
first, d priority on the positive vector, radial backstop, no charging
reserve and no damping term). The stand-in returns the per-axis differences
and the backstop flag to the next tick. Every tick the testbench compares the
currents before and after the decoupling, the filter states, the
integrators, the outputs, the negative bases and the damping term with the
model within 2e-4 pu and the cut and the anchor within 1e-3 pu, checks the
clock of each valid bit and of ``o_done``, that the cut raises no
``o_done``, that ``cut_tick`` follows ``ref_tick``, and that the bases do
not change after ``vref_n_valid`` rises. Its stand-in for imb_mod also
returns the shares and ``vlim_pos``, so ``a_vlim_cut_reachable`` runs in
every tick. The cases other than ``cut`` drive a VLIM and an
``IMAX`` of 4 pu, so their cut is zero and their figures are those of the
controller alone. The test script then checks this document against both
compiled tables, the bank and ``CC_REG_RESET``, checks that ``CC_N_REGS``
is one more than the highest register of the schedules, and replays every
logged cut and frame through the engine model of dv/model with its own
implementation of the side logic above, helper and lag included, which must
match the register file and flags bit for bit.

The random control runs (``make test-ctrl_random``) check the cut of every
tick against the law computed in floating point from the values that the
cut used, within 1e-3 pu. They leave out ticks in which a vector of the cut
reaches 15 pu, ticks whose impedance lies outside the legal range of 1/16
to 5.6 pu and ticks whose lag residual lies within 1e-3 pu of its
threshold, and they count the voltage
cut, the current bound alone and ``cut_ilim`` on host and outer references.
Their results are given in Top-level testbench (Control datapath harness,
Results).

The whole-chip profile (``make test-top_profile``), in which F follows the
apex by 6 R + 16 clocks of the modulator, passes with a largest latency of
398 clocks.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``reset``
     - State after reset, the first tick, a reset in mid-tick and a strobe in
       the first clock after it
   * - ``transforms``
     - Calibration with unequal gains and offsets at OSR 32, 200 and 256,
       Clarke, Park into both frames at 24 angles with both sequences
       present, damping and ``o_norm``
   * - ``sequences``
     - Sequence separation: three mixes of positive and negative current,
       decoupled and filtered values within 2e-3 pu of the true sequences
       and no 2 omega ripple above 2e-3 pu after 800 ticks
   * - ``decoupling``
     - Sign and size of omega L decoupling in both frames at omega 1.0 and
       1.2
   * - ``step``
     - Positive-sequence step with the reset gains on the closed loop,
       settling, overshoot and the negative sequence left at zero
   * - ``nseq_step``
     - Negative-sequence step from imb_outer on the closed loop, and rejection
       of a negative-sequence grid voltage with a zero reference
   * - ``preset``
     - 300 ticks with ``run`` low, changing v-dq and a ``k_ff`` commit, each
       integrator within half an LSB of an independent rounding of
       ``(1 - k_ff) v``, with differences, backstop and saturation set. The
       first tick with ``run`` high starts from the preset, ignores that
       feedback and requests the grid voltage within 1e-3 pu after the
       proportional and decoupling terms. ``run`` changing after F
   * - ``backstop``
     - Integrators of both frames frozen while ``sat_cur`` is held and the
       error pushes, unwinding when the error reverses. With
       ``backstop_cur`` held, the negative integrators keep their exact
       value and the positive ones integrate, and the negative ones resume
       in the first tick after it. Integrator clamp
   * - ``tracking``
     - The tracking term for six pairs of fixed differences on both positive
       axes, with no tracking in the negative frame, within 2e-5 pu. Then a
       reactive step of -0.8 pu into the limit with the reset gains and
       recovery when the limit is raised
   * - ``gain``
     - ``k_ff`` commits of 0.5 to 1.0 and back while running: the integrators
       move by ``(old - new) v`` within 2e-5 pu, and the change of the
       request in the tick of the commit and in the tick after it stays
       within 1e-4 pu of its change in the tick before. A commit in a tripped
       tick presets with the new gain, a commit in the tick in which the
       gates are enabled ends at ``(1 - new) v``, and a commit that keeps
       ``k_ff`` moves nothing
   * - ``refs``
     - References from imb_outer and from the bank, and ``i_host_ref``
       sampled at F
   * - ``damping``
     - A capacitor current at the fundamental in both sequences, matched to
       the grid voltage, over 40 angles and frequencies from 0.96 to 1.04 pu:
       each damping component within 2e-5 pu of zero, also after a ``k_d``
       commit from 1.5 to 3.0. Then a 1,100 Hz component turning forwards,
       backwards and both ways on top of it: the damping term within 5e-5 pu
       of minus ``k_d`` times that component
   * - ``bases``
     - 60 ticks with both sequences of current and voltage: output minus base
       equals ``kp_n`` times pd- and pq- within two LSBs. Then both bases at
       the output clamp, high on d- and low on q-
   * - ``cut``
     - Host references in eight pairs against six pairs of VLIM and
       ``IMAX``, three ticks each: a feasible reference leaves a cut of
       exactly zero, the cut is within 1e-3 pu of the law with the lag,
       computed in real numbers by the testbench, and the PI runs on the
       reference in use. Then three stopped ticks (the link hold takes VLIM
       at once), a commit of ``r_g`` and ``x_g`` alone in a running tick,
       whose first cut must meet the law, a damping share and a v-dq that
       both filters must follow slowly, a fall of the damping share (the
       filter must fall slowly) and a fall and rise of VLIM (the hold must
       fall at once, close the band at once and rise through it at 2^-14
       pu per tick).
       Every tick of every case also checks the cut, the anchor, their flags,
       ``cut_ilim`` away from the decisions and the clocks of ``cut_valid``
       and ``anchor_valid``. The case must see a tick without a cut, a
       voltage cut, a current bound alone and ``cut_ilim``

.. list-table:: Results of ``make test-cc``
   :header-rows: 1

   * - Figure
     - Result
   * - Ticks replayed bit for bit through the engine model (14 runs)
     - 9,544 of 9,544
   * - Largest damping component for a capacitor current at the fundamental
       in both sequences, ``k_d`` 1.5 and 3.0
     - 8.6e-6 pu
   * - Largest difference of the damping term from minus ``k_d`` times a
       1,100 Hz component, ``k_d`` 1.5
     - 6.4e-6 pu
   * - Sequence separation after 800 ticks, worst deviation from the true
       sequences
     - 6.2e-5 pu
   * - Positive step of (0.8, -0.4) pu, reset gains
     - 90 % after 14 ticks, peak 102.8 %
   * - Negative step of (0.3, 0.2) pu from imb_outer, reset gains
     - 90 % after 15 ticks, peak 102.6 %
   * - Residual I- against a grid V- of (0.2, -0.1) pu after 1,200 ticks
     - 0.0004 pu
   * - Reactive step of -0.8 pu after 300 ticks at a limit of 1.005 pu,
       reset gains, once the limit is raised
     - settles at -0.803 pu, peak -0.821 pu (2.6 % over)
   * - Largest difference of the cut from the law with the lag, first part
       of the ``cut`` case (bound 1e-3 pu)
     - 1.56e-4 pu
   * - Cut in the first tick after a commit of ``r_g`` 0.02 and ``x_g`` 0.3
       pu alone, against the law
     - (-0.13153, 0.76345) pu against (-0.13152, 0.76338) pu

The closed-loop cases use an inductive plant without grid impedance, so
they check the structure and the signs, not the figures of the
`Negative-sequence performance`_ table. Those are measured by the top-level
tests ``top_nseq_zero`` and ``top_nseq_limit``.

