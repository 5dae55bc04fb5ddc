Recorder registers
------------------

The fault recorder is not built yet, so every access to 0x300 to 0x37F is
answered with ``o_pslverr``. The table below is the planned map. The recorder
writes one record of four selected 16-bit signals per tick into a ring of 512
records. After a trigger it keeps ``PRE`` records from before the trigger
and stops when the rest of the ring is filled.

.. list-table::
   :header-rows: 1
   :widths: 9 15 8 10 58

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x300
     - ``REC_CTRL``
     - see bits
     - 0
     - [0] ``ARM`` (RW), record and wait for a trigger. [1] ``TRIGGER``
       (W1P), host trigger. [8] ``TRIG_FAULT``, [9] ``TRIG_SUPERVISOR``
       (supervisor leaves NORMAL) and [10] ``TRIG_HOST`` (RW), enabled
       trigger sources.
   * - 0x304
     - ``REC_SELECT``
     - RW
     - 0x0C0B_0A09
     - Signal select of the four 16-bit slots, one byte each, slot 0 in
       [7:0]. Codes 0 to 11 are the calibrated channels, 12 and 13 omega and
       ``|V+|``, 14 to 17 the dq currents of both sequences, 18 to 21 the voltage
       references, 22 to 24 the compare values. The 16 bits are bits 27:12 of
       the Q12.20 value.
   * - 0x308
     - ``REC_PRE``
     - RW
     - 128
     - [8:0] records kept from before the trigger.
   * - 0x30C
     - ``REC_STATUS``
     - RO
     - 0
     - [1:0] state (IDLE 0, ARMED 1, TRIGGERED 2, DONE 3), [24:16] ring
       position of the trigger record.
   * - 0x310
     - ``REC_INDEX``
     - RW
     - 0
     - [8:0] record to read, counted from the oldest record.
   * - 0x314
     - ``REC_DATA_LO``
     - RO
     - 0
     - Slots 0 and 1 of the record at ``REC_INDEX``. This read may take one
       wait state when it meets the recorder write of the tick.
   * - 0x318
     - ``REC_DATA_HI``
     - RO
     - 0
     - Slots 2 and 3 of the same record. Reading it advances ``REC_INDEX``.
