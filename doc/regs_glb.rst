Global registers
----------------

The global region at 0x000 identifies the block and holds the gate enable,
the commit and fault-clear requests, the sticky status and the interrupt
enable. Words 7 to 31 are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 9 14 9 13 55

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``GLB_ID``
     - RO
     - 0x494D_4250
     - Block identifier.
   * - 0x004
     - ``GLB_VERSION``
     - RO
     - 0x0001_0000
     - Register map version, [31:16] major and [15:0] minor.
   * - 0x008
     - ``GLB_CTRL``
     - see bits
     - 0
     - [0] ``GATE_EN`` (RW), gate enable and run request.
       [1] ``HOST_TRIP`` (W1P), host trip event to the fault logic.
       [2] ``CLEAR`` (W1P), fault clear to the fault logic and the sequencer.
       [3] ``COMMIT`` (W1P), commit request. All bits are written through
       byte 0.
   * - 0x00C
     - ``GLB_COMMIT``
     - RO
     - 0
     - [0] ``PENDING``, a commit waits for the next apex. Pending banks
       refuse writes while it is set.
   * - 0x010
     - ``GLB_STATUS``
     - W1C
     - 0
     - Sticky events, one bit each: [0] ``SDM_SAT`` modulator saturation,
       [1] ``SDM_STUCK`` stuck channel, [2] ``SD_CLK_MISSING`` missing
       modulator clock, [3] ``OFFSET_DONE`` auto offset finished,
       [4] ``INTERLOCK`` gate interlock error, [5] ``CMP_SAT`` compare
       saturation, [6] ``OVERRUN`` sequencer overrun, [7] ``WATCHDOG``,
       [8] ``PHASE_JUMP``, [9] ``LOSS_OF_SYNC``, [10] ``TRIP`` the stage
       became tripped (``GLB_STAT.TRIPPED`` rose),
       [11] ``COMMIT_APPLIED``, [12] ``FRAME_DROP`` frame dropped by the
       measurement, [13] ``OFFSET_ABORT`` auto offset aborted, [14] ``NORM_ERR``
       OSR outside 32 to 256, [15] ``FAULT`` fault latched by imb_prot,
       [16] ``CLEAR_REFUSED``, [17] ``SUP_CHANGE`` supervisor state change,
       [18] ``SUP_TRIP`` supervisor entered TRIP, [19] ``REC_TRIGGER``
       recorder trigger record written, [20] ``REC_DONE`` recording
       finished, [21] ``CUT`` imb_cc cut the positive-sequence reference on
       either axis, [22] ``CUT_ILIM`` the current limit won over the voltage
       limit in the cut, [31:23] spare event inputs. An event beats a clear
       of its bit in the same clock.
   * - 0x014
     - ``GLB_IRQ_EN``
     - RW
     - 0
     - Interrupt enable, one bit per ``GLB_STATUS`` bit.
   * - 0x018
     - ``GLB_STAT``
     - RO
     - inputs
     - Chip state from the top: [4:0] ``FIRST_FAULT`` (``fault_e`` of the
       first latched fault), [8] ``TRIPPED``, [9] ``GATES_OFF``, [10] ``RUN``
       (``GATE_EN`` set and the gates not blocked, so 0 while a fault is
       latched and during the settling time), [11] ``LOCKED`` (PLL lock),
       [13:12] ``SUP_STATE`` (ride-through supervisor), [14] ``CUT`` and
       [15] ``CUT_ILIM`` (the cut flags of the last tick, below). Bits
       [7:5] and [31:16] read 0.

The auto-offset start and channel are in the measurement region. The gate
enable lives here because it belongs to no single unit.

Cut of the feasible reference
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

imb_cc exports the cut of the positive-sequence current reference once per
tick (doc/cc.rst), as a flag per axis, a flag that the current limit won,
and a valid bit that rises in the clock the cut of the tick is written and
falls at the next frame. ``imb_regs_cut`` in imb_top turns them into status
in the clock the valid bit rises:

* ``GLB_STATUS.CUT`` is set in the next clock if either axis flag is set,
  and ``GLB_STATUS.CUT_ILIM`` if the current-limit flag is set.
* ``GLB_STAT.CUT`` (either axis flag) and ``GLB_STAT.CUT_ILIM`` take the
  flags of that tick from the next clock on, and keep them until the cut of
  a later tick is written. Reset clears them.

A tick therefore raises each event at most once, so a bit that you clear
while the valid bit is still high stays clear until a later tick cuts again.
Flags that change while the valid bit is high are not seen. The recorder
keeps the three flags in its state word (doc/regs_rec.rst).
