imb_mod coefficient bank
------------------------

You write the pending copy at 0x700. The active copy, which the modulator
reads, is at 0xB00 and changes only at the apex after a commit. A
coefficient word uses bits 17:0 as a signed number and the other bits read
as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Format
     - Meaning
   * - 0x00
     - ``OFS_VP``
     - 31:0
     - 0x0000_0000
     - Q12.20
     - Offset of the normalised upper half-link channel
   * - 0x04
     - ``GAIN_VP``
     - 17:0
     - 0x0_8000
     - Q3.14
     - Gain from the normalised channel to per unit (2.0)
   * - 0x08
     - ``OFS_VN``
     - 31:0
     - 0x0000_0000
     - Q12.20
     - Offset of the normalised lower half-link channel
   * - 0x0C
     - ``GAIN_VN``
     - 17:0
     - 0x0_8000
     - Q3.14
     - Gain of the lower half-link (2.0)
   * - 0x10
     - ``K_LIM``
     - 17:0
     - 0x1_279A
     - Q0.17
     - Vector limit as a fraction of Vp + Vn (75674, just below 1/sqrt(3))
   * - 0x14
     - ``K_NP``
     - 17:0
     - 0x0_4000
     - Q3.14
     - Neutral-point offset per unit of Vp - Vn (1.0)

Words 0x18 and above are not mapped, so an access to them gets PSLVERR.
