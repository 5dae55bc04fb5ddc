Protection registers
--------------------

The protection region at 0x200 holds eight configuration words, which you
can read and write, followed by four read-only status words. Words 12 to 31
are unmapped. Reserved bits read as 0 and ignore writes. Every configuration
field is used from the clock after the write. The Protection page explains
the fields. Source bit n in ``PROT_EN``, ``PROT_LATCHED`` and
``PROT_ACTIVE`` is the source with ``fault_e`` code n (``FLT_INTERLOCK`` = 1
to ``FLT_HOST`` = 14). Thresholds are signed and in filter units, in which
modulator full scale reads 4,096 (1 pu is 1,365.3 on a current channel and
2,048 on a half-link channel).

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
     - [14:1] ``EN``, enable of each fault source. A disabled source is
       neither latched nor shown as active, and it never refuses a clear.
   * - 0x204
     - ``PROT_OC``
     - RW
     - 0x8000_7FFF
     - [15:0] ``OC_HI`` and [31:16] ``OC_LO``, window of the six current
       comparators. A value above ``OC_HI`` or below ``OC_LO`` asserts the
       comparator.
   * - 0x208
     - ``PROT_HYST``
     - RW
     - 0x0000_0000
     - [14:0] ``HYST``, unsigned hysteresis band of every comparator.
   * - 0x20C
     - ``PROT_DC``
     - RW
     - 0x8000_7FFF
     - [15:0] ``DC_OV``, over-voltage threshold of each half-link.
       [31:16] ``DC_UV``, under-voltage threshold of the total link
       (Vp + Vn).
   * - 0x210
     - ``PROT_BLANK``
     - RW
     - 0x0050_0040
     - [9:0] ``OC_BLANK``, clocks for which a current comparator ignores
       new values after a switching edge of its phase (64). [23:16]
       ``DESAT_BLANK``, clocks for which a desat input is ignored after the
       turn-on of its switch pair (80).
   * - 0x214
     - ``PROT_GLITCH``
     - RW
     - 0x0000_0808
     - [7:0] ``DESAT_GLITCH`` and [15:8] ``TRIP_GLITCH``, deglitch count of
       the desat inputs and of the trip input (8 each). An input asserts its
       source after it has been active for the count plus one clocks.
   * - 0x218
     - ``PROT_SETTLE``
     - RW
     - 0x0000_0040
     - [15:0] ``SETTLE``, trip-bus settling time in clocks after an accepted
       clear, 0 acts as 1 (64).
   * - 0x21C
     - ``PROT_FILT``
     - RW
     - 0x0000_0005
     - [2:0] ``SHIFT``, decimation of the sinc2 filters, R = 2^SHIFT.
       Values below 3 act as 3 and values above 6 act as 6, so R is 8 to 64
       (5, R = 32).
   * - 0x220
     - ``PROT_FAULT``
     - RO
     - 0x0000_0400
     - [4:0] ``FIRST``, ``fault_e`` code of the first fault latched since
       the last accepted clear, 0 when none is latched. [8] ``TRIPPED``, a
       source is latched. [9] ``CLEAR_REFUSED``, the last clear was refused.
       [10] ``SETTLING``, the settling time runs.
   * - 0x224
     - ``PROT_LATCHED``
     - RO
     - 0x0000_0000
     - [14:1] latched sources.
   * - 0x228
     - ``PROT_ACTIVE``
     - RO
     - 0x0000_0000
     - [14:1] enabled sources asserted in this clock, before the masks of
       the clear clock and the settling time.
   * - 0x22C
     - ``PROT_CMP``
     - RO
     - 0x0000_0000
     - [5:0] state of the current comparators of channels 3 to 8. [7:6]
       over-voltage comparators of channels 9 and 10. [8] under-voltage
       comparator, before the run qualification. [21:16] desat inputs after
       blanking and deglitch. [24] trip input after its deglitch. These
       bits ignore ``PROT_EN``.
