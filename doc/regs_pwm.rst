PWM registers
-------------

The PWM region at 0x180 holds two configuration words, which you can read
and write, followed by two read-only status words. Words 4 to 31 are
unmapped. Reserved bits read as 0 and ignore writes. The fields are
explained on the PWM and gate stage page, and every configuration field is
sampled by the unit at the clock given there, so a write takes effect at an
apex.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x180
     - ``PWM_CFG0``
     - RW
     - 0x08A0_1388
     - [14:0] ``T_HALF``, half period in clocks, 512 to 32,767 (5,000).
       Values below 512 act as 512. [23:16] ``DEAD_TIME``, clocks of
       12.5 ns, 0 acts as 1 (160, 2 us). [31:24] ``SYNC_LIMIT``, largest
       sync correction per half period in clocks (8).
   * - 0x184
     - ``PWM_CFG1``
     - RW
     - 0x0000_00F0
     - [15:0] ``MIN_PULSE``, minimum request length in clocks, 0 disables
       the elimination (240, 3 us). [16] ``SYNC_FOLLOW``, 1 follows
       ``i_sync``, 0 is master (0).
   * - 0x188
     - ``PWM_STAT0``
     - RO
     - 0x0024_0002
     - [15:0] ``CARRIER``, carrier value. [16] ``RISING``, the carrier
       counts up. [17] ``INTERLOCK``, sticky interlock error, cleared by the
       host clear. [18] ``GATES_OFF``, all twelve gates are low.
       [19] ``TRIP``, trip in force. [20] ``GATE_EN``, gate enable in force.
       [21] ``HOLD``, internal reset. [22] ``SYNC_SEEN``, the follower found
       a master valley at its last valley.
   * - 0x18C
     - ``PWM_STAT1``
     - RO
     - 0x1388_0000
     - [11:0] ``GATE``, the gate outputs. [31:16] ``LENGTH``, length of the
       current half period in clocks, with the sync correction.

The status reset values are those read during the internal reset once the
inner gates are low. From the release to the first apex the carrier counts
up from 0, and the upper half of ``PWM_STAT0`` reads 0x000D (``RISING``,
``GATES_OFF`` and ``TRIP`` set), because imb_prot holds its trip while it
settles after a reset (Protection page).
