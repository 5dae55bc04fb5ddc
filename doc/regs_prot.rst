Protection registers
--------------------

imb_prot is not built yet, so every access to 0x200 to 0x27F is answered with
``o_pslverr``. The table below is the planned map. Source bit n is the source
with ``fault_e`` code n (``FLT_INTERLOCK`` = 1 to ``FLT_HOST`` = 14).
Thresholds are in the units of the fast sinc2 outputs, signed 16 bits.

.. list-table::
   :header-rows: 1
   :widths: 9 16 8 13 54

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x200
     - ``PROT_EN``
     - RW
     - 0x0000_7FFE
     - [14:1] enable of each fault source. A disabled source is neither
       latched nor shown as active.
   * - 0x204
     - ``PROT_OC``
     - RW
     - 0x8000_7FFF
     - [15:0] ``OC_HI`` and [31:16] ``OC_LO``, window of the six current
       comparators. A sample above ``OC_HI`` or below ``OC_LO`` asserts the
       comparator.
   * - 0x208
     - ``PROT_OC_HYST``
     - RW
     - 0
     - [15:0] hysteresis band. An asserted comparator releases when the
       sample is back inside the window by this amount.
   * - 0x20C
     - ``PROT_TIMING``
     - RW
     - 0x0010_1010
     - [7:0] ``BLANK``, clocks a comparator is masked after a switching edge
       of its phase. [15:8] ``DESAT_GLITCH`` and [23:16] ``TRIP_GLITCH``,
       deglitch time of the desat and trip inputs in clocks.
   * - 0x210
     - ``PROT_DC``
     - RW
     - 0x0000_7FFF
     - [15:0] ``DC_OV``, over-voltage threshold of each half-link.
       [31:16] ``DC_UV``, under-voltage threshold of the total link, checked
       while running.
   * - 0x214
     - ``PROT_SETTLE``
     - RW
     - 64
     - [15:0] trip-bus settling time in clocks after an accepted clear,
       before the trip input is sampled again.
   * - 0x218
     - ``PROT_FAULT``
     - RO
     - 0
     - [4:0] ``FIRST`` (``fault_e`` of the first latched fault), [8]
       ``TRIPPED``, [9] ``CLEAR_REFUSED`` (the last clear met an active
       external or measured source).
   * - 0x21C
     - ``PROT_LATCHED``
     - RO
     - 0
     - [14:1] latched sources.
   * - 0x220
     - ``PROT_ACTIVE``
     - RO
     - 0
     - [14:1] sources asserted in this clock.
