Sequencer registers
-------------------

The sequencer region at 0x080 holds three configuration words followed by
three read-only status words. Words 6 to 31 are unmapped. Reserved bits read
as 0 and ignore writes. The fields are explained on the Sequencer page.

.. list-table::
   :header-rows: 1
   :widths: 9 18 8 10 55

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x080
     - ``SEQ_LIMIT``
     - RW
     - 480
     - [8:0] ``LAT_LIMIT``, latency limit in clocks. A write above 480
       stores 480.
   * - 0x084
     - ``SEQ_FRAME_TIMEOUT``
     - RW
     - 2,000
     - [15:0] ``FRAME_TIMEOUT``, clocks after an apex within which a frame
       must arrive. 0 disables the frame check. Read in every clock, so a
       write is used from the clock after its access clock, and a value
       below the clocks already counted raises the loss in that clock.
   * - 0x088
     - ``SEQ_APEX_TIMEOUT``
     - RW
     - 10,000
     - [16:0] ``APEX_TIMEOUT``, clocks after an apex within which the next
       apex must arrive. 0 disables the apex check. Read in every clock
       as ``FRAME_TIMEOUT``.
   * - 0x08C
     - ``SEQ_LATENCY``
     - RO
     - 0
     - [15:0] ``LAT_LAST``, latency of the last shadow request.
       [31:16] ``LAT_MAX``, largest latency since reset or the last clear.
   * - 0x090
     - ``SEQ_TICK``
     - RO
     - 0
     - [31:0] ``TICK``, apexes since reset, wrapping.
   * - 0x094
     - ``SEQ_FLAGS``
     - RO
     - 0
     - [15:0] ``OVERRUN_COUNT``, ticks that overran, saturating.
       [16] ``OVERRUN``, [17] ``WATCHDOG`` and [18] ``FAULT``, latched until
       a clear. Causes, latched until a clear: [20] ``CAUSE_LATE``,
       [21] ``CAUSE_SYNC``, [22] ``CAUSE_CC``, [23] ``CAUSE_MOD``,
       [24] ``FRAME_LOST``, [25] ``APEX_LOST``. [29:28] ``OUTER_PHASE``.
