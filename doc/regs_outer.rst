Outer-loop registers
--------------------

imb_outer has a configuration region at 0x280 to 0x2FF and a coefficient
bank at 0x600 (pending copy) and 0xA00 (active copy). Voltages and currents
are Q12.20 per unit, and times count outer ticks (every fourth control tick,
250 us at the default T_HALF). doc/outer.rst gives the rules that use them.

Configuration region
^^^^^^^^^^^^^^^^^^^^

These words change without a commit, because they select modes and
supervisor limits rather than loop gains. imb_outer latches them at the frame
strobe F of every tick, so a write takes effect at the next outer tick whose
F comes after it. Unlisted addresses of the region answer with ``o_pslverr``.

.. list-table::
   :header-rows: 1
   :widths: 9 18 8 13 52

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x280
     - ``OUTER_MODE``
     - RW
     - 0x0000_0004
     - [0] ``HOST_REF``, 1 makes imb_cc take its references from its own
       bank (commissioning), 0 from imb_outer. [1] ``DROOP``, 0 takes the
       normal reactive reference from ``Q_REF`` and 1 from the voltage
       droop. [2] ``SUP_EN``, enables the ride-through supervisor.
   * - 0x284
     - ``OUTER_SAG_ENTER``
     - RW
     - 0x000E_6666
     - ``|V+|`` below which the supervisor enters SAG (0.9 pu).
   * - 0x288
     - ``OUTER_SAG_EXIT``
     - RW
     - 0x000F_3333
     - ``|V+|`` above which it leaves SAG for RECOVERY (0.95 pu).
   * - 0x28C
     - ``OUTER_RAMP``
     - RW
     - 200
     - [15:0] length of RECOVERY in outer ticks.
   * - 0x290 to 0x29C
     - ``OUTER_ENV_V0`` to ``OUTER_ENV_V3``
     - RW
     - 0x0002_6666, 0x0007_3333, 0, 0
     - Voltage breakpoints of the envelope (0.15 pu, 0.45 pu), in any
       order.
   * - 0x2A0 to 0x2AC
     - ``OUTER_ENV_T0`` to ``OUTER_ENV_T3``
     - RW
     - 600, 4000, 0, 0
     - [15:0] outer ticks allowed in a row below the matching breakpoint
       (150 ms, 1 s). TRIP is entered when they run out. 0 disables the
       breakpoint.
   * - 0x2B0
     - ``OUTER_STATE``
     - RO
     - 0
     - [1:0] supervisor state (NORMAL 0, SAG 1, RECOVERY 2, TRIP 3),
       [31:16] outer ticks spent in the present state, saturating.

Coefficient bank
^^^^^^^^^^^^^^^^

Word N is at byte offset 4N. A Q12.20 word uses all 32 bits. Every other
word uses bits 17:0 as a signed number, and bits 31:18 are not writable and
read as zero. Word 2 has 20 fractional bits, so its range is [-0.125, 0.125)
and its step is 9.5e-7. Words 18 to 63 are unmapped. ``IMAX`` must lie
between 0 and 1.9 pu, because the limit rounds 2 ``IMAX`` to Q3.15 and the
ramp weights to Q2.16.

.. _outer-bank:

====  ==============  ======  ===========  ==================================================
Word  Name            Format  Reset        Description
====  ==============  ======  ===========  ==================================================
0     ``VDC_REF``     Q12.20  0x0020_0000  DC-link voltage reference Vp + Vn (2.0 pu)
1     ``KP_DC``       Q3.14   0x0000_5333  DC-link proportional gain, pu current per pu (1.3)
2     ``KI_TS_DC``    Q0.20   0x0001_EB85  DC-link integral gain times 250 us (0.120)
3     ``Q_REF``       Q12.20  0x0000_0000  Normal reactive current reference with DROOP clear
4     ``K_DROOP``     Q3.14   0x0000_8000  Droop gain, pu current per pu voltage (2.0)
5     ``V_REF``       Q12.20  0x0010_0000  Voltage reference of the droop (1.0 pu)
6     ``IMAX``        Q12.20  0x0010_0000  Limit of the peak phase current (1.0 pu)
7     ``CURVE_V0``    Q12.20  0x000E_6666  Curve breakpoint 0 (0.9 pu)
8     ``CURVE_V1``    Q12.20  0x0006_6666  Curve breakpoint 1 (0.4 pu)
9     ``CURVE_V2``    Q12.20  0x0000_0000  Curve breakpoint 2
10    ``CURVE_V3``    Q12.20  0x0000_0000  Curve breakpoint 3
11    ``CURVE_S0``    Q3.14   0x0003_8000  Slope below breakpoint 0 (-2.0)
12    ``CURVE_S1``    Q3.14   0x0000_8000  Slope below breakpoint 1 (2.0)
13    ``CURVE_S2``    Q3.14   0x0000_0000  Slope below breakpoint 2
14    ``CURVE_S3``    Q3.14   0x0000_0000  Slope below breakpoint 3
15    ``K_NEG``       Q3.14   0x0000_0000  Negative-sequence current per pu of V- in SAG
16    ``I_FLOOR``     Q12.20  0x0000_A3D7  Import floor of the DC-link loop (0.04 pu)
17    ``REF_STEP``    Q12.20  0x0001_0000  Step of iq+, ``|I-|`` or ``IMAX`` that skips the clamp (0.0625 pu)
====  ==============  ======  ===========  ==================================================

The curve is the sum of ``CURVE_S_i`` times the depth of ``|V+|`` below
``CURVE_V_i``, so each slope adds to the slopes of the higher breakpoints.
The defaults give -2.0 pu of iq+ per pu of depth below 0.9 pu and a flat
-1.0 pu below 0.4 pu.

``I_FLOOR`` is the active current that reactive priority leaves to the
DC-link loop. The reactive parts are scaled to ``IMAX - I_FLOOR``, and the
active limit never falls below ``I_FLOOR``. Values below 0 act as 0 and
values above ``IMAX`` as ``IMAX``. With 0 the limit gives reactive current
the whole of ``IMAX``.

``REF_STEP`` decides in which outer ticks the DC-link integrator is not
clamped to the active current. When iq+, the ``|I-|`` reference or ``IMAX``
differs from its value in the last outer tick by more than ``REF_STEP``, the
clamp waits one outer tick for the cut that imb_cc makes of the new
references. The reset value of 0.0625 pu is eight times the largest change
of iq+ between outer ticks that the droop makes in the droop case of the
floating-point model (0.0079 pu, ``make test-model_outer``), so the droop
never skips the clamp, and a set-point step, a sag entry or a commit of
``IMAX`` does. 0 skips the clamp after any change, and 0x7FFF_FFFF never
skips it. A negative value skips it in every outer tick, which leaves the
integrator bounded by the word range only.
