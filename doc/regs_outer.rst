Outer-loop registers
--------------------

imb_outer is not built yet, so every access to its configuration region
(0x280 to 0x2FF) and to its bank (0x600 to 0x6FF and the active copy at
0xA00 to 0xAFF) is answered with ``o_pslverr``. The tables below are the
planned maps. Voltages and currents are Q12.20 per unit, and times count
outer ticks (every fourth control tick).

Configuration region
^^^^^^^^^^^^^^^^^^^^

These words change without a commit, because they select modes and
supervisor limits rather than loop gains.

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
     - 0
     - [0] ``ENABLE``, run the outer loop. [1] ``DROOP``, 0 takes the
       reactive reference from ``Q_REF`` and 1 from the voltage droop.
       [2] ``SUP_EN``, enable the ride-through supervisor.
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
     - [15:0] recovery ramp length in outer ticks.
   * - 0x290 to 0x29C
     - ``OUTER_ENV_V0`` to ``OUTER_ENV_V3``
     - RW
     - 0
     - Voltage breakpoints of the ride-through envelope, ascending.
   * - 0x2A0 to 0x2AC
     - ``OUTER_ENV_T0`` to ``OUTER_ENV_T3``
     - RW
     - 0
     - [15:0] time allowed below the matching voltage breakpoint. TRIP is
       entered when it runs out.
   * - 0x2B0
     - ``OUTER_STATE``
     - RO
     - 0
     - [1:0] supervisor state (NORMAL 0, SAG 1, RECOVERY 2, TRIP 3),
       [31:16] outer ticks spent in the present state, saturating.

Coefficient bank
^^^^^^^^^^^^^^^^

The bank has no calibrated channel, so the offset and gain pattern of the
other banks does not apply. Gains use bits 17:0, Q3.14 unless stated.

.. list-table::
   :header-rows: 1
   :widths: 9 16 8 13 54

   * - Word
     - Name
     - Mask
     - Reset
     - Contents
   * - 0
     - ``VDC_REF``
     - 0xFFFF_FFFF
     - 0x0020_0000
     - DC-link voltage reference (2.0 pu, the sum of both halves).
   * - 1
     - ``KP_DC``
     - 0x0003_FFFF
     - 0x0000_4000
     - DC-link PI proportional gain.
   * - 2
     - ``KI_TS_DC``
     - 0x0003_FFFF
     - 0x0000_0100
     - DC-link PI integral gain times the outer tick time.
   * - 3
     - ``Q_REF``
     - 0xFFFF_FFFF
     - 0
     - Reactive current reference with ``DROOP`` clear.
   * - 4
     - ``K_DROOP``
     - 0x0003_FFFF
     - 0x0000_4000
     - Voltage droop gain.
   * - 5
     - ``V_REF``
     - 0xFFFF_FFFF
     - 0x0010_0000
     - Voltage reference of the droop (1.0 pu).
   * - 6
     - ``IMAX``
     - 0xFFFF_FFFF
     - 0x0010_0000
     - Current limit of ``|I+| + |I-|`` (1.0 pu).
   * - 7 to 10
     - ``CURVE_V0`` to ``CURVE_V3``
     - 0xFFFF_FFFF
     - 0
     - Breakpoints of the reactive-current curve in SAG.
   * - 11 to 14
     - ``CURVE_S0`` to ``CURVE_S3``
     - 0x0003_FFFF
     - 0
     - Slope of the curve above each breakpoint.
   * - 15
     - ``K_NEG``
     - 0x0003_FFFF
     - 0
     - Negative-sequence current gain times V- (0 gives balanced currents).
   * - 16 to 63
     - none
     -
     -
     - Unmapped.
