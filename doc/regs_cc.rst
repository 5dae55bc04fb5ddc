imb_cc coefficient bank
-----------------------

The bank of imb_cc is at 0x500 (pending copy) and 0x900 (active copy). Word N
is at byte offset 4N. A Q12.20 word uses all 32 bits. Every other word uses
bits 17:0 as a signed number, and bits 31:18 are not writable and read as
zero. The reset values of ``kp``, ``ki_ts``, ``x_dec``, ``k_ff`` and ``k_d``
are the tuned defaults of doc/tuning.rst, and so are those of ``kp_n``,
``ki_ts_n`` and ``k_track``.

.. _cc-bank:

====  ==============  ======  ===========  ================================================
Word  Name            Format  Reset        Description
====  ==============  ======  ===========  ================================================
0     ``ofs_iga``     Q12.20  0x0000_0000  Offset of iga, normalised (1.0 is full scale)
1     ``gain_iga``    Q3.14   0x0000_C000  Gain of iga, pu per normalised unit (3.0)
2     ``ofs_igb``     Q12.20  0x0000_0000  Offset of igb
3     ``gain_igb``    Q3.14   0x0000_C000  Gain of igb
4     ``ofs_igc``     Q12.20  0x0000_0000  Offset of igc
5     ``gain_igc``    Q3.14   0x0000_C000  Gain of igc
6     ``ofs_ica``     Q12.20  0x0000_0000  Offset of ica
7     ``gain_ica``    Q3.14   0x0000_C000  Gain of ica
8     ``ofs_icb``     Q12.20  0x0000_0000  Offset of icb
9     ``gain_icb``    Q3.14   0x0000_C000  Gain of icb
10    ``ofs_icc``     Q12.20  0x0000_0000  Offset of icc
11    ``gain_icc``    Q3.14   0x0000_C000  Gain of icc
12    ``kp``          Q3.14   0x0000_4000  Proportional gain, pu volt per pu current (1.0)
13    ``ki_ts``       Q0.18   0x0000_0100  Integral gain times the tick (2^-10)
14    ``x_dec``       Q3.14   0x0000_08F6  omega_base L for decoupling, pu (0.14)
15    ``k_ff``        Q3.14   0x0000_2000  Grid-voltage feedforward gain (0.5)
16    ``k_d``         Q3.14   0x0000_8000  Capacitor-current damping gain, pu (2.0)
17    ``int_max``     Q12.20  0x0018_0000  Integrator limit, pu (1.5), non-negative
18    ``out_max``     Q12.20  0x0020_0000  Output limit, pu (2.0), non-negative
19    ``id_ref``      Q12.20  0x0000_0000  d-axis reference of the positive sequence, pu
20    ``iq_ref``      Q12.20  0x0000_0000  q-axis reference of the positive sequence, pu
21    ``kp_n``        Q3.14   0x0000_4000  Proportional gain of the negative sequence (1.0)
22    ``ki_ts_n``     Q0.18   0x0000_0100  Integral gain times the tick, negative sequence
23    ``id_n_ref``    Q12.20  0x0000_0000  d-axis reference of the negative sequence, pu
24    ``iq_n_ref``    Q12.20  0x0000_0000  q-axis reference of the negative sequence, pu
25    ``k_lpf``       Q1.17   0x0000_070F  DDSRF filter gain per tick (0.013786)
26    ``k_lpf_keep``  Q1.17   0x0001_F8F1  One minus ``k_lpf`` (0.986214)
27    ``k_track``     Q3.14   0x0000_0010  Anti-windup tracking gain per tick (1/1024)
28    ``c_f``         Q0.18   0x0000_3333  Filter capacitance, pu (0.05)
29    ``r_ss``        Q3.14   0x0000_0052  Series resistance R of the cut, pu (0.005)
30    ``r_g``         Q3.14   0x0000_0000  Grid resistance R_g of the cut, pu
31    ``x_g``         Q3.14   0x0000_0000  Grid reactance X_g of the cut, pu
32    ``v_margin``    Q12.20  0x0000_3958  Margin m of the feasible limit, pu (0.014)
33    ``k_damp_lpf``  Q1.17   0x0000_1000  Gain of the damping-share filter per tick (2^-5)
34    ``k_vn_lpf``    Q1.17   0x0000_0200  Gain of the ``|v-dq|`` filter per tick (2^-8)
35    ``k_cut_lag``   Q1.17   0x0000_0800  Lag gain of the cut reference per tick (2^-6)
====  ==============  ======  ===========  ================================================

``ki_ts`` and ``ki_ts_n`` have 18 fractional bits, so their range is
[-0.5, 0.5) and their step is 3.8e-6. A Q3.14 word would resolve only
6.1e-5, which is 6 % of the tuned value. The negative-sequence gains start
from the positive-sequence ones.

``c_f`` is the filter capacitance in per unit of the impedance base
(omega_base C times the base impedance). The damping term subtracts the
capacitor current that ``c_f`` and the grid-voltage sequences predict at
the fundamental, so ``k_d`` acts on the resonance only (doc/cc.rst). The
word has the format of ``ki_ts``, so it covers [-0.5, 0.5) in steps of
3.8e-6 pu, and the reset value is 0.049999 pu. Set it to the capacitance of
your filter. A wrong value leaves ``k_d`` times the error of the predicted
current, about ``k_d`` times 0.01 pu per 0.01 pu of ``c_f`` error at rated
voltage, in the damping term.

The four reference words are read only while ``OUTER_MODE.HOST_REF`` is 1.
By default the references come from imb_outer.

``k_track`` multiplies the difference between the applied and the requested
positive-frame voltage that imb_mod returns, once per tick. Useful values lie
between 0 and 1 (doc/cc.rst). A commit that changes ``k_ff`` moves the
integrators in the first tick after the apex, so the applied voltage does
not step.

The DDSRF filter is a first-order low pass, ``f = k_lpf_keep * f + k_lpf *
i`` per tick. The reset values place its corner at omega / sqrt 2 for a 50 Hz
grid and the 62.5 us tick (``k_lpf = 1 - exp(-2 pi 50 Ts / sqrt 2)``), the
usual choice for DDSRF. Both words are written by you, and their sum must be
1.0 (131072) to keep the filter gain at one. A Q1.17 word covers [-1, 1).

Words 29 to 35 set the cut of the positive references (doc/cc.rst,
Feasible reference). ``r_ss`` and ``x_dec`` give the filter impedance Z_f,
and ``r_g`` and ``x_g`` the grid impedance Z_g behind which the cut takes
the source voltage. The unit forms the admittance 1 / (Z_f + Z_g) from these
four words in every cut, so you can commit Z_g alone, for example from a
grid-impedance estimate, and the next cut uses it. With Z_g at its reset
value of 0 the cut works on the filter voltage and converges through the
lag. ``|Z_f + Z_g|`` must lie between 1/16 pu and 5.6 pu, and the sums of
the resistances and of the reactances must each lie in [-8, 8) pu. Outside
that range the admittance saturates and the cut no longer meets the law
(doc/cc.rst, Feasible reference), although the unit and the model still
agree bit for bit. The reset value of ``r_ss`` is 0.005 pu.

``v_margin`` is a voltage, but it costs a current of ``v_margin / x_dec`` at
the limit, 0.10 pu with the reset bank, and you should keep it near that
current. It must be 0 or above.

``k_vn_lpf`` and ``k_damp_lpf`` are the gains of the two first-order
filters of the feasible limit, in both directions. The first filters the
``|v-dq|`` of imb_sync, a time constant of 256 ticks (16 ms) at the reset
value. The second filters the damping share that imb_mod took, 32 ticks
(2 ms) at the reset value. A faster damping filter lets the LC transient of
a sag or of a gate enable into the limit and cuts the reference. A Q1.17
word covers [-1, 1), and only values between 0 and 1 are useful. The link
hold has no word, because it follows VLIM with fixed constants (doc/cc.rst).

``k_cut_lag`` sets how fast the reference in use follows the target of the
cut, by ``k_cut_lag`` of the distance per tick, a time constant of 64 ticks
at the reset value of 2^-6, which the loop model finds convergent at SCR 2
and 3 with Z_g at 0. The engine takes one minus the gain in Q1.17,
so values between 0 and 1 are useful. The reset values of words 33 to 35
are those of the floating-point model of the ride-through cases
(doc/model.rst).
