Measurement registers
---------------------

The measurement region at 0x100 holds three configuration words, which you
can read and write, followed by five read-only status words. Reserved bits
read as 0 and ignore writes. The fields are explained on the Measurement unit
page.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x100
     - ``NORM``
     - RW
     - 0x8A00_0080
     - ``norm_t``: [31:27] shift, [26:9] mant, [8:0] OSR. Latched at every
       apex when the OSR is 32 to 256. Write mant / 2^shift = 2^20 / OSR^3
       with mant in [2^16, 2^17). The reset value is OSR 128, mant 65536,
       shift 17.
   * - 0x104
     - ``LIMIT``
     - RW
     - 0x0200_F028
     - [7:0] ``SAT_RUN``, run length above which ``sat_run`` is set (40).
       [15:8] ``SAT_LEVEL``, level flag threshold in 1/256 of R^3 (240).
       [25:16] ``STUCK_LIMIT``, run length above which ``stuck`` is set
       (512). A value of 0 disables its flag.
   * - 0x108
     - ``OFS``
     - RW
     - 0x0000_0000
     - [0] ``start``, a 0-to-1 change starts an auto-offset run and clearing
       it aborts the run. [7:4] ``ch``, channel 0 to 10. [11:8] ``n``, the run
       averages 2^n samples.
   * - 0x10C
     - ``STAT_FLAGS``
     - RO
     - 0
     - [11:0] ``sat`` per channel (the fault level to imb_prot), [23:12]
       ``stuck``, [24] ``clk_missing``, [25] ``norm_err`` (the last apex
       rejected ``NORM``).
   * - 0x110
     - ``STAT_SAT``
     - RO
     - 0
     - [11:0] ``sat_run``, [23:12] ``sat_level``.
   * - 0x114
     - ``STAT_OFS``
     - RO
     - 0
     - [0] ``busy``, [1] ``done``, [2] ``abort``, [7:4] channel of the last
       run, [31:16] samples taken in the last run.
   * - 0x118
     - ``STAT_OFS_VAL``
     - RO
     - 0
     - Offset written by the last run (Q12.20). Valid while ``done`` is set.
   * - 0x11C
     - ``STAT_COUNT``
     - RO
     - 0
     - [15:0] frames sent, [31:16] frames dropped. Both wrap.

Every status bit is a live value. The sticky bits and interrupts come from
the unit's events (``sdm_evt_t``) through the global status word.
