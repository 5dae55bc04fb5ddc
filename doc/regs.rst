Registers
=========

imb_regs is the APB4 slave of the block. It holds the global control and
status registers, the configuration words of the sequencer, measurement, PWM,
protection, outer-loop and recorder units, and the coefficient banks of
imb_sync, imb_cc, imb_outer and imb_mod. It also serves the host side of the
fault recorder (imb_rec, doc/regs_rec.rst). Each bank exists twice. You write
the pending copy, the units compute with the active copy, and a commit copies
every pending bank to its active copy in the one clock of the next carrier
apex, so a set of gains always changes between two ticks and never inside one.

imb_regs is built from the following modules, each in its own file under
``rtl/regs``:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``imb_regs``
     - Configuration words, coefficient banks, auto-offset routing and the
       write strobes of each register
   * - ``imb_regs_apb``
     - APB handshake, error decode, the registered read address, read
       multiplexer, the registered read data and error, and the wait states
   * - ``imb_regs_status``
     - ``GLB_CTRL``, commit state, ``GLB_STATUS``, ``GLB_IRQ_EN`` and
       ``o_irq``
   * - ``imb_regs_rec``
     - ``REC_CTRL.ARM``, the recorder start, stop and trigger pulses and
       ``REC_INDEX``
   * - ``imb_regs_cfg``
     - Storage of one configuration region
   * - ``imb_regs_bank``
     - Pending and active copy of one coefficient bank
   * - ``imb_regs_cut``
     - Status events and last-tick flags of the cut of imb_cc
       (doc/regs_glb.rst). It is placed in imb_top beside imb_regs and
       reaches it through ``i_evt`` and ``i_glb_stat``.


Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 6 20 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous reset, active low.
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[11:0]``,
       ``i_pwdata[31:0]``, ``i_pstrb[3:0]``, ``i_pprot[2:0]``
     - in
     - logic
     - APB4 request.
   * - ``o_pready``, ``o_prdata[31:0]``, ``o_pslverr``
     - out
     - logic
     - APB4 response.
   * - ``i_apex``
     - in
     - logic
     - Carrier apex from imb_pwm, one clock.
   * - ``o_glb_cfg``
     - out
     - ``glb_cfg_t``
     - Gate enable level and the host trip, clear and commit pulses.
   * - ``i_glb_stat``
     - in
     - ``glb_stat_t``
     - Chip state shown in ``GLB_STAT``.
   * - ``o_seq_cfg``, ``o_sdm_cfg``, ``o_pwm_cfg``
     - out
     - ``<u>_cfg_t``
     - Configuration words of the unit.
   * - ``o_prot_cfg``, ``o_outer_cfg``
     - out
     - ``<u>_cfg_t``
     - Configuration words of imb_prot and imb_outer.
   * - ``i_seq_stat``, ``i_sdm_stat``, ``i_pwm_stat``, ``i_prot_stat``,
       ``i_outer_stat``
     - in
     - ``<u>_stat_t``
     - Status words of the unit, read only.
   * - ``o_sync_coef``, ``o_cc_coef``, ``o_mod_coef``, ``o_outer_coef``
     - out
     - ``<u>_coef_t``
     - Active coefficient banks.
   * - ``o_rec_cfg``
     - out
     - ``rec_cfg_t``
     - Recorder configuration. Its ``trigger`` bit is the host trigger
       pulse.
   * - ``o_rec_start``
     - out
     - logic
     - One clock after a ``REC_CTRL`` write with byte 0 strobed and
       ``ARM`` = 1.
   * - ``i_rec_stat``
     - in
     - ``rec_stat_t``
     - Recorder state shown in ``REC_STATUS``.
   * - ``o_rec_rd``, ``o_rec_index[8:0]``
     - out
     - logic
     - Macro read request for a data read, and ``REC_INDEX``.
   * - ``i_rec_busy``
     - in
     - logic
     - The recorder writes the macro in this clock.
   * - ``i_rec_data[63:0]``
     - in
     - logic
     - Macro output, one clock after ``o_rec_rd``.
   * - ``i_ofs_wr``, ``i_ofs_ch[3:0]``, ``i_ofs_val``
     - in
     - logic, ``q_t``
     - Auto-offset result from imb_sdm, one clock.
   * - ``i_evt``
     - in
     - ``evt_t``
     - Status events, one clock each.
   * - ``o_irq``
     - out
     - logic
     - Interrupt.

APB transfers
-------------

imb_regs registers the word address of every transfer in its setup clock.
The read multiplexer works from the registered address in the first access
clock, and its result is held in a flop that drives ``o_prdata`` in the
second access clock, so a register read waits exactly one clock.
``o_pslverr`` is decoded from ``i_paddr``, ``i_pwrite`` and the commit state
in the setup clock and held in a flop, so a write completes in its first
access clock. A recorder data read takes the macro word into the same flop
at the end of its first access clock, so it also waits one clock. No path
runs from an APB input through the read multiplexer, and ``o_prdata``,
``o_pslverr`` and ``o_pready`` are driven from flops. The APB timing section
of the Interface page gives the wait states of every kind of access.

Read data of a register is its content in the first access clock, before
any update that this clock makes. An event or auto-offset result in the
setup clock therefore shows in the read, and one in either access clock
shows in the next read. A recorder data read reads the macro two clocks
before the clock that completes it (doc/regs_rec.rst). A write to a
pending bank is refused when a commit is still pending in its access clock,
so the refusal depends on the commit state of the access clock. A write
updates the register at the end of the access clock, so the new value is
seen by the units and by a read from the next clock on.

While ``i_rst_n`` is low, ``o_pready`` is low, no write takes effect, and a
transfer that is in its access phase waits. It completes in the first clock
after the reset ends, against the reset state. A register read whose setup
clock is the last reset clock has its wait clock after the reset, as any
register read. A recorder data read held over the reset reads the macro at
the reset position in every reset clock, so it completes in the second clock
after the reset. In a reset clock the sampled read data of a register that
imb_regs holds is its reset value. Status words of other units are sampled
as they are, because those units are in reset too.

Bits 1:0 of ``i_paddr`` are ignored. ``i_pstrb`` selects the bytes that a
write changes. ``i_pprot`` is accepted and ignored. The block has no
secure or privileged registers.

``o_pslverr`` is raised in the access clock of:

* a read or write of an address that the map below does not hold, and
* a write to a pending bank while a commit is pending.

A transfer answered with an error changes no state. ``o_prdata`` is 0 for a
write, for a read that is answered with an error, in the wait clocks of a
read and outside the access phase. It is undefined while a
transfer waits for the reset. ``o_pslverr`` is high only in access clocks.

Access types
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Behaviour
   * - RW
     - Read and write. Bits outside the word's write mask are read only and
       keep their reset value.
   * - RO
     - Read only. A write is ignored and answered without error.
   * - W1C
     - A written 1 clears the bit. A written 0 has no effect.
   * - W1P
     - A written 1 gives a one-clock pulse on the unit port in the clock
       after the write. The bit reads as 0.

Address map
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Addresses
     - Region
     - Contents
   * - 0x000 to 0x07F
     - Global
     - Global registers of the Interface page, words 7 to 31 unmapped
   * - 0x080 to 0x0FF
     - Sequencer
     - configuration, then status words
   * - 0x100 to 0x17F
     - Measurement
     - configuration, then status words
   * - 0x180 to 0x1FF
     - PWM and gate stage
     - configuration, then status words
   * - 0x200 to 0x27F
     - Protection
     - configuration, then status words (Protection registers of the
       Interface page)
   * - 0x280 to 0x2FF
     - Outer loop configuration
     - configuration, then ``OUTER_STATE`` (Outer-loop registers of the
       Interface page)
   * - 0x300 to 0x37F
     - Fault recorder
     - Fault recorder of the Interface page, words 7 to 31 unmapped
   * - 0x380 to 0x3FF
     - none
     - unmapped
   * - 0x400, 0x500, 0x600, 0x700 (+0x000 to 0x0FF)
     - Pending bank of imb_sync, imb_cc, imb_outer and imb_mod
     - ``<U>_BANK_WORDS`` words, the rest unmapped
   * - 0x800 to 0xBFF
     - Active copy of each bank, at its pending address plus 0x400
     - read only, same words as the pending bank
   * - 0xC00 to 0xFFF
     - none
     - unmapped

Register header
^^^^^^^^^^^^^^^

``sw/imb_regs.h`` is generated by ``sw/gen_header.py`` from the register
package. It gives the base of every region, the address, reset value and
write mask of every word, and the address, shift, width, mask and reset value
of every field. Field macros are named by region and field
(``IMB_SEQ_CFG_<FIELD>_*``, ``IMB_SEQ_STAT_<FIELD>_*``,
``IMB_SYNC_COEF_<WORD>_*``), and a field of a named register by the register
(``IMB_GLB_STATUS_TRIP_*``, ``IMB_REC_INDEX_INDEX_*``). A bank field covers
the bits that its word stores, which are 17:0 for a coefficient, 15:0 for a
count and all 32 for a Q12.20 value. Each word of a breakpoint table has its
own macros, numbered as on the Interface page (``IMB_OUTER_CFG_ENV_T0_*`` to
``IMB_OUTER_CFG_ENV_T3_*``).

Configuration regions
^^^^^^^^^^^^^^^^^^^^^

The sequencer, measurement, PWM, protection and outer-loop regions share one
layout, and the first four words of the recorder region follow it too. Word i
of the region, for i below ``<U>_CFG_WORDS``, is configuration word i (RW
through ``<U>_CFG_WMASK``, reset ``<U>_CFG_RESET``). Status word j follows at
word ``<U>_CFG_WORDS`` + j (RO). Words beyond the status words are unmapped.
The table of each region is in its section of the Interface page.

One configuration field is treated specially. A write that would set the
sequencer latency limit (``SEQ_LIMIT.LAT_LIMIT``) above 480 stores 480. The
write is not refused, because 480 is the limit that the specification sets.

Coefficient banks
^^^^^^^^^^^^^^^^^

Word i of a bank is at its base plus 4i. Bits outside ``<U>_BANK_WMASK`` are
read only and keep ``<U>_BANK_RESET``. In every bank, word 2i is the offset
and word 2i+1 the gain of the unit's i-th calibrated channel. The active copy
of a bank is read at the pending address plus 0x400. Writes there are
ignored, because the active copy changes only by a commit or an auto-offset
result.

The outer-loop bank has no calibrated channel, so the offset and gain pattern
does not apply to it and no auto-offset result reaches it.

Commit
------

You write the new gains and limits into the pending banks, then write 1 to
``GLB_CTRL.COMMIT``. The request sets ``GLB_COMMIT.PENDING`` at the end of
its access clock. In the next clock in which ``i_apex`` is high and
``PENDING`` is set:

#. Every word of the sync, cc, outer and mod pending banks is copied to its
   active copy at the end of that clock. The units see the new banks from
   the next clock on.
#. ``PENDING`` clears at the end of that clock.
#. ``GLB_STATUS.COMMIT_APPLIED`` is set in the next clock.

While ``PENDING`` is set, a write to any pending bank is answered with
``o_pslverr`` and changes nothing. This holds for the apex clock that applies
the commit too, because ``PENDING`` clears only at its end. A bank that the
active units use therefore never holds a mix of committed and uncommitted
words. Poll ``GLB_COMMIT.PENDING``, or wait for ``COMMIT_APPLIED``, before
you write the next set.

The copy does not depend on the trip state. A commit requested while the
gates are tripped is applied at the next apex as usual, because imb_pwm keeps
the carrier and its apexes running while tripped.

The new gains act from the frame that follows the apex. imb_cc compensates
a change of ``k_ff`` in that tick by moving its integrators, so a new
feedforward gain does not step the applied voltage. Every other gain takes
effect without compensation (doc/cc.rst).

A commit in mid-set
^^^^^^^^^^^^^^^^^^^

Without the write lock, the following sequence would apply a pair of gains
that was never committed. You write Kp = A and Ki = A and request a commit
just after an apex. Before the next apex you write Kp = B. The copy at that
apex would put Kp = B and Ki = A into use. With the lock the write of B is
refused, the apex applies Kp = A and Ki = A, and the pending copy still reads
Kp = A. Write B after ``PENDING`` has cleared and commit again.

Auto offset
-----------

imb_sdm delivers an auto-offset result as ``i_ofs_wr`` with a channel and a
Q12.20 value. In that clock the value is written to both copies of the
channel's offset word (word 2i of the owning bank), through the word's write
mask.

.. list-table::
   :header-rows: 1

   * - Channel
     - Bank
     - Word
   * - 0, 1, 2 (va, vb, vc)
     - sync
     - 0, 2, 4
   * - 3 to 8 (grid and converter currents)
     - cc
     - 0, 2, 4, 6, 8, 10
   * - 9, 10 (Vp, Vn)
     - mod
     - 0, 2
   * - 11 to 15
     - none
     - ignored

A result is written while a commit is pending as well, because the host write
lock does not apply to it. It is the only way an active word changes outside
a commit.

Status and interrupt
--------------------

Each bit of ``GLB_STATUS`` is set in the clock after its event in ``i_evt``
and stays set until you write 1 to it. ``COMMIT_APPLIED`` is set by imb_regs
itself, ORed with the ``i_evt`` bit of that name (tie it low in the top).
The spare bits behave the same way, so a later event source only needs a
connection in the top.

Every event of imb_sdm, imb_prot, the supervisor, imb_seq, the recorder and
the cut of imb_cc has its own ``GLB_STATUS`` bit (Global registers of the
Interface page). When an event and a write of 1 to its bit fall in the same
clock, the event wins and the bit stays set, so an event is never lost to a
clear of an older one.

``o_irq`` is a flop. It is high in the clock after a clock in which
``GLB_STATUS`` and ``GLB_IRQ_EN`` share a set bit, so it follows a status or
enable change by one clock and an event by two clocks.

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same clock
     - Outcome
   * - Bank write in the apex clock of a pending commit
     - Error, no state change. The apex applies the commit without it.
   * - Bank write between a commit request and its apex
     - Error, no state change.
   * - Commit request while one is pending, also in the apex clock that
       applies it
     - Merged into the pending one. One copy, one ``COMMIT_APPLIED``. The
       other fields of the ``GLB_CTRL`` write take effect.
   * - Commit request in an apex clock with no commit pending
     - ``PENDING`` is set. The copy waits for the next apex.
   * - Commit pending while tripped, or ``i_evt.trip`` in the apex clock
     - The copy is applied as usual.
   * - Auto-offset result and a host write to the same pending word
     - The host value goes to the pending copy, the offset to the active
       copy.
   * - Auto-offset result and a host write to another word
     - Both take effect.
   * - Auto-offset result in the apex clock of a pending commit
     - The offset goes to both copies of its word. Every other word is copied
       from the pending copy.
   * - Event and a write of 1 to the same ``GLB_STATUS`` bit
     - The bit stays set.
   * - Transfer in its access phase when the reset starts
     - The transfer waits with ``o_pready`` low. It completes against the
       reset state in the first clock after the reset ends, a recorder data
       read in the second.
   * - Event, auto-offset result or status input change during a register
       read
     - The read returns the register as it stands in its first access
       clock. An event or auto-offset result in either access clock, and a
       status input change in the second access clock, show in the next
       read.
   * - Recorder data read whose setup clock is a record write clock
     - The write goes first. The read waits one more clock with
       ``o_pready`` low and returns the record after the write
       (doc/regs_rec.rst).

Reset
-----

Reset returns every configuration word to ``<U>_CFG_RESET``, both copies of
every bank to ``<U>_BANK_RESET``, ``GLB_CTRL.GATE_EN``, ``GLB_STATUS``,
``GLB_IRQ_EN`` and ``REC_INDEX`` to 0, and clears ``PENDING``, the pulses, the
recorder wait state and ``o_irq``. A commit that is pending when reset starts is
dropped. An access can complete
in the first clock after the reset ends.

Verification
------------

``make test-regs`` runs a testbench with its own APB host and a
clock-by-clock model of this page, which checks every response, the wait
states and every output port in every clock. The recorder macro is replaced
by a pattern of the read index, so the model also checks ``o_rec_rd`` and
``o_rec_index``. Its cases are:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Case
     - Content
   * - ``map``
     - All 1,024 word addresses after reset, which gives the reset value,
       access type and error response of every register of every region,
       then writes of all ones, all zeros and random data with random byte
       strobes in random order, each followed by a read. Unaligned
       addresses, the clock in which read data is taken, control pulses and
       the latency-limit clamp.
   * - ``status``
     - Every status bit, its interrupt enable and its clear, and an event in
       the clock of its clear.
   * - ``commit``
     - Commit atomicity over all four banks, the refused write between
       request and apex (the Kp and Ki case above), every collision in the
       table, and auto offset on every channel against host writes.
   * - ``reset``
     - Resets of one to six clocks during setup and access phases, a
       one-clock reset in the setup clock of a read of five registers, an
       access in the first clock after reset, and random resets in traffic.
   * - ``random``
     - 6,000 random transfers against random apexes, record writes,
       auto-offset results, events and status inputs (two seeds).
   * - ``cut``
     - ``imb_regs_cut`` wired as in imb_top: every combination of the cut
       flags, a clear while the valid bit is high, both interrupt enables, a
       cut in the access clock of its clear, reset, then 2,000 random ticks
       with flags that change while valid against random status reads,
       clears and enables.

``make test-rec`` connects imb_regs to imb_rec and the macro model and
checks the recorder against its own model of doc/regs_rec.rst: the
pre-trigger window on a wrapped ring, trigger records at index 0 and 511, a
trigger before the window has filled, data reads that meet a record write,
a fault during a read, resets while armed, triggered and during a read, the
two status events, and the cut codes 28 and 29 beside codes 30 and 255,
which record 0.

``make test-reg_header`` checks ``sw/imb_regs.h`` against the register
package. It takes the width of a field that fills a word from the write mask
of that word, because the package declares coefficient and count words with
32 bits.

The bank module also carries three properties for SymbiYosys under
``FORMAL``: no host write reaches a locked bank, the active copy changes only
by a commit or an auto-offset result, and a commit copies the whole pending
bank. ``formal/regs/regs_commit.sby`` proves them with imb_regs as the top by
k-induction at depth 4 (smtbmc with yices), and ``make formal`` runs it.
