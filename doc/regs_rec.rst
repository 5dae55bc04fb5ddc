Fault recorder
--------------

The fault recorder (imb_rec) keeps the last 512 control ticks of four 16-bit
signals in the single-port SRAM macro ``RM_IHPSG13_1P_512x64_c2_bm_bist``.
While it is armed it writes one 64-bit record per tick into the macro as a
ring. When a trigger arrives it keeps ``REC_PRE`` records from before the
trigger, fills the rest of the ring with the records that follow, and stops.
You then read the ring through ``REC_INDEX`` and the two data words.

Registers
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 9 15 8 12 56

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x300
     - ``REC_CTRL``
     - see bits
     - 0
     - [0] ``ARM`` (RW), see the state rules below. It clears itself when
       the recorder enters DONE. [1] ``TRIGGER`` (W1P),
       host trigger, reads 0. [8] ``TRIG_FAULT``, [9] ``TRIG_SUPERVISOR``
       and [10] ``TRIG_HOST`` (RW), enables of the three trigger sources.
   * - 0x304
     - ``REC_SELECT``
     - RW
     - 0x1B0D_0F0E
     - Observation code of each slot, one byte per slot, slot 0 in [7:0].
       The reset value records Id+, Iq+, ``|V+|`` and the state word.
   * - 0x308
     - ``REC_PRE``
     - RW
     - 128
     - [8:0] ``PRE``, records kept from before the trigger record.
   * - 0x30C
     - ``REC_STATUS``
     - RO
     - 0
     - [1:0] ``STATE`` (IDLE 0, ARMED 1, TRIGGERED 2, DONE 3).
       [2] ``WRAPPED``, 512 or more records were written since arming.
       [12:4] ``NEXT``, ring position of the next write.
       [24:16] ``TRIG_INDEX``, index of the trigger record.
   * - 0x310
     - ``REC_INDEX``
     - RW
     - 0
     - [8:0] ``INDEX``, record that the data words read, counted from the
       oldest record.
   * - 0x314
     - ``REC_DATA_LO``
     - RO
     - none
     - Slots 0 ([15:0]) and 1 ([31:16]) of the record at ``INDEX``.
   * - 0x318
     - ``REC_DATA_HI``
     - RO
     - none
     - Slots 2 ([15:0]) and 3 ([31:16]) of the same record. The read
       advances ``INDEX`` by one, from 511 to 0.

Words 7 to 31 of the region are unmapped and answer with ``o_pslverr``.

Records
^^^^^^^

A record is written in every apex clock (``i_apex`` of imb_regs high) while
the state is ARMED or TRIGGERED, and in no other clock. Slot n of the record
holds bits 27:12 of observation word ``REC_SELECT`` byte n, as the word
stands in that apex clock. A code of 30 or above records 0. In the macro,
slot n occupies bits 16n+15 to 16n of the 64-bit word.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Code
     - Signal
     - Recorded bits 15:0
   * - 0 to 11
     - Channel 0 to 11 normalised by its 1/R^3, before the offset and the
       gain (``OBS_CH_FIRST`` + channel)
     - Q12.20 bits 27:12 of the normalised frame word
   * - 12
     - omega of the current copy (``OBS_OMEGA``), the value that imb_sync
       wrote in the tick before and that this tick used
     - Q12.20 bits 27:12
   * - 13
     - ``|V+|`` (``OBS_VP_MAG``)
     - Q12.20 bits 27:12
   * - 14 to 17
     - Id+, Iq+, Id-, Iq- (``OBS_ID_P`` to ``OBS_IQ_N``)
     - Q12.20 bits 27:12
   * - 18 to 21
     - Voltage references vd+, vq+, vd-, vq- (``OBS_VREF_PD`` to
       ``OBS_VREF_NQ``)
     - Q12.20 bits 27:12
   * - 22 to 24
     - Compare value of phase a, b, c that imb_mod wrote in the tick
       (``OBS_CMP_A`` to ``OBS_CMP_C``), also in a tick that overran,
       whose set the apex does not load
     - The 16-bit compare count
   * - 25
     - PLL angle (``OBS_THETA``)
     - Turns, bits 27:12 of the Q4.28 angle, 2^-16 turn per count
   * - 26
     - ``|V-|`` (``OBS_VN_MAG``)
     - Q12.20 bits 27:12
   * - 27
     - State word (``OBS_STATE``)
     - [1:0] supervisor state, [8:4] ``FIRST_FAULT`` of imb_prot
       (``fault_e``), [12] tripped, [13] d-axis cut, [14] q-axis cut,
       [15] current limit won in the cut, other bits 0. The cut flags are
       bits 25 to 27 of the observation word.
   * - 28, 29
     - Cut of the positive-sequence current reference, d and q
       (``OBS_CUT_D``, ``OBS_CUT_Q``), the feasible reference minus the
       requested one
     - Q12.20 bits 27:12

Because the apex clock ends the tick, a record holds the results of the
tick whose frame followed the previous apex. The channels are recorded as
the frame brought them, because the calibrated values live only in the
engine register files and would need a copy of their own, and you can
apply the offset and gain of the active bank to them. The compare values are the
set that imb_mod wrote in the tick, which the apex loads unless the tick
overran, and the state word is the state in the apex clock. The observation words are the ``o_obs`` output of imb_ctrl, with the
fault code and tripped bit added to the state word in imb_top.

Arming and triggers
^^^^^^^^^^^^^^^^^^^

The recorder sees a ``REC_CTRL`` write in the clock after its access clock,
and its state changes at the end of that clock. An apex in that clock or
earlier is handled in the old state.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Condition
     - From state
     - Result
   * - Write of ``REC_CTRL`` with byte 0 strobed and ``ARM`` = 1
     - IDLE, DONE
     - ARMED. ``NEXT``, ``WRAPPED`` and ``TRIG_INDEX`` return to 0 and any
       earlier trigger is forgotten.
   * - The same write
     - ARMED, TRIGGERED
     - No change. The recording goes on.
   * - Write of ``REC_CTRL`` with byte 0 strobed and ``ARM`` = 0
     - any
     - IDLE. ``NEXT``, ``WRAPPED`` and ``TRIG_INDEX`` keep their values,
       so a stopped ring can still be read.
   * - Trigger
     - ARMED
     - The trigger is latched. The next record becomes the trigger record.
   * - Trigger
     - IDLE, TRIGGERED, DONE
     - Ignored.
   * - Trigger record written
     - ARMED
     - TRIGGERED, or DONE at once when it completes the ring.
   * - Last record written
     - TRIGGERED
     - DONE. No further record is written, and ``ARM`` clears itself at
       the end of the same clock.

Because ``ARM`` reads 0 in DONE, a driver that changes another field of
``REC_CTRL`` by a read-modify-write writes ``ARM`` = 0. That write only
moves DONE to IDLE and keeps the ring, so you must write ``ARM`` = 1 on
purpose to record again.

Two requests can meet in one clock:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in the same clock
     - Outcome
   * - Host write of ``REC_CTRL`` byte 0 in its access clock, and the last
       record, which clears ``ARM``
     - The write is applied after the clear. ``ARM`` = 1 arms the recorder
       again in the next clock, from DONE, and ``ARM`` = 0 leaves it in
       IDLE.
   * - ``ARM`` = 0 seen by the recorder (the clock after the access clock)
       in an apex clock that also writes the trigger record
     - The record and the trigger are handled in the old state:
       ``TRIG_INDEX`` is stored and ``GLB_STATUS.REC_TRIGGER`` is set. Then
       the state becomes IDLE.

A trigger is any of the following, each counted only while its enable is
set:

* ``TRIG_FAULT``, a fault latched by imb_prot, in the clock of its
  ``GLB_STATUS.FAULT`` event.
* ``TRIG_SUPERVISOR``, the supervisor state leaving NORMAL, in the first
  clock in which ``OUTER_STATE`` is not NORMAL after a clock in which it was.
* ``TRIG_HOST``, a write of 1 to ``REC_CTRL.TRIGGER``, in the clock after its
  access clock.

The trigger record is the record of the first apex clock at or after the
trigger clock, so a trigger in an apex clock makes that clock's record the
trigger record. A ``TRIGGER`` written together with ``ARM`` = 1 from IDLE is
ignored, because the recorder is still IDLE when it sees both. To capture
the next ticks by hand, write ``ARM`` = 1 first and ``TRIGGER`` = 1 in a
later write.

``NEXT`` starts at 0 on arming and advances by one, modulo 512, with every
record. ``WRAPPED`` is set when ``NEXT`` returns to 0. When the trigger record
is written at ring position T, the recorder stores

* ``TRIG_INDEX`` = ``PRE`` if ``WRAPPED`` is set, else the smaller of T and
  ``PRE``, with ``PRE`` as it stands in that clock, and
* the oldest position O = (T - ``TRIG_INDEX``) mod 512.

It then writes records until the record at position (O - 1) mod 512 has been
written, and enters DONE at the end of that clock. The ring then holds 512
records written since arming, ``TRIG_INDEX`` of them before the trigger
record and 511 - ``TRIG_INDEX`` after it. When the trigger arrives before
``PRE`` records were written, fewer records come from before it and more from
after it, so every record in a finished ring belongs to the present
recording.

``GLB_STATUS.REC_TRIGGER`` is set in the clock after the trigger record is
written, and ``GLB_STATUS.REC_DONE`` in the clock after the last record is
written (both in the same clock when one record does both).

Reading records
^^^^^^^^^^^^^^^

``INDEX`` selects the record at ring position

  P = (B + ``INDEX``) mod 512, where B = ``NEXT`` if ``WRAPPED`` is set, else 0.

In DONE, B is the oldest position O, so ``INDEX`` 0 is the oldest record,
``INDEX`` = ``TRIG_INDEX`` is the trigger record and ``INDEX`` 511 is the last
record written. To read the whole ring, write 0 to ``REC_INDEX`` and read
``REC_DATA_LO`` and ``REC_DATA_HI`` 512 times. The same rule holds in the
other states with the ring as it stands, so once the ring has wrapped, the
record at a given index moves by one position at every record write. Records
that were not written since arming return old contents. The macro is not
reset, so before the first recording they are undefined.

The macro has one port. A data read reads the macro in its setup clock, at
the position P of that clock. The selected half of the macro output is taken
into the response flops of imb_regs in the first access clock, so the
transfer waits one clock and completes in its second access clock. When the
setup clock is also a record write clock, the write goes first. The read
then reads the macro in the first access clock, the transfer waits one more
clock, and it completes in its third access clock with the record as it
stands after the write (so with B and ``NEXT`` advanced). Every write
completes without wait states, and every other recorder read waits one clock
as any register read. Two record writes are a whole tick apart, so a read
meets at most one of them.

``REC_DATA_HI`` advances ``INDEX`` at the end of the clock that completes it.
``REC_DATA_LO`` leaves it alone, so you can read slots 0 and 1 again.

Reset
^^^^^

Reset stops a recording in any state. The state returns to IDLE, ``NEXT``,
``WRAPPED``, ``TRIG_INDEX``, ``INDEX`` and the trigger latch to 0, and the
configuration words to their reset values. The macro keeps its contents, but
a recording cut by reset is not marked in any way, so treat the ring as
invalid after a reset. A data read whose access phase spans the reset
completes after it, as described on the register page, and reads position 0.
