Interface
=========

imb_top is the converter-control fast path of one three-level NPC power
stage. It runs on one 80 MHz clock. Twelve sigma-delta bitstreams come in,
one control tick is computed per carrier apex, and twelve interlocked gate
signals go out. The host configures the block through an APB4 port.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 8 68

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - System clock, 80 MHz. The only clock of the block.
   * - ``i_rst_n``
     - in
     - 1
     - Reset, active low. It passes a two-flop reset synchronizer, so it
       takes effect and releases two clocks after the pin. Every flop behind
       it has a synchronous reset.
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control.
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``i_pstrb``
     - in
     - 4
     - APB4 byte strobes of a write.
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection. Accepted and ignored.
   * - ``o_pready``, ``o_prdata``, ``o_pslverr``
     - out
     - 1, 32, 1
     - APB4 response. ``o_pready`` is low while the block is in reset and
       in the wait clock of a read (APB timing below).
   * - ``o_irq``
     - out
     - 1
     - Interrupt, high while any enabled sticky status bit is set.
   * - ``o_sd_clk``
     - out
     - 1
     - Modulator clock, ``i_clk`` divided by four (20 MHz), from a flop.
   * - ``i_sd_clk``
     - in
     - 1
     - Modulator clock as it returns through the isolators. Asynchronous.
   * - ``i_sd_data``
     - in
     - 12
     - Modulator bitstreams. Asynchronous. Channel order below.
   * - ``o_gate``
     - out
     - 12
     - Gate signals. Bits 4p+3 down to 4p are S1, S2, S3, S4 of phase p
       (a = 0, b = 1, c = 2).
   * - ``i_desat``
     - in
     - 6
     - Desaturation detector outputs, active high. Asynchronous. Bit 2p
       watches S1 and S2 of phase p and bit 2p+1 watches S3 and S4
       (doc/prot.rst).
   * - ``i_trip_n``
     - in
     - 1
     - Trip input from a shared trip bus, active low. Asynchronous. It
       stops the gates but never drives ``o_trip`` (doc/prot.rst).
   * - ``o_trip``
     - out
     - 1
     - Trip output, high while a locally originated fault is latched.
   * - ``i_sync``
     - in
     - 1
     - Carrier sync input from a parallel stage. Asynchronous.
   * - ``o_sync``
     - out
     - 1
     - Carrier sync output, one clock at each valley.

Every asynchronous input passes a two-flop synchronizer before use, so an
input edge is seen two clocks late.

.. list-table:: Measurement channels
   :header-rows: 1

   * - Channel
     - Signal
     - Default full scale
   * - 0, 1, 2
     - Grid voltages va, vb, vc
     - 2.0 pu
   * - 3, 4, 5
     - Grid-side currents
     - 3.0 pu
   * - 6, 7, 8
     - Converter-side currents
     - 3.0 pu
   * - 9, 10
     - Upper and lower DC half-link voltages Vp and Vn
     - 2.0 pu
   * - 11
     - Spare (decimated and framed, feeds no loop)
     - none

Per unit is the nominal peak phase voltage and the rated peak current. A
modulator bit 1 counts +1 and a bit 0 counts -1.

Number formats
--------------

Every loop state is Q12.20 signed (32 bits). Coefficients are 18-bit signed
mantissas whose scaling the step that uses them fixes. sin and cos are Q2.16.
Angles are in turns, Q12.20, wrapped to [-0.5, 0.5). doc/engine.rst gives the
arithmetic, including rounding and saturation.

Control tick
------------

The carrier counts 0 up to T_HALF and back down to 0. Both turning points are
apexes, so a control tick lasts T_HALF clocks (5,000 clocks, 62.5 us, by
default). At an apex the following happens in the same clock:

#. imb_pwm copies the shadow compare set to the active set.
#. imb_regs copies every pending coefficient bank to the active bank if a
   commit is pending.
#. imb_seq advances the tick count and the outer-loop phase.

The sinc3 window of the apex is centred on it, so its frame becomes valid
about 1.5 R modulator bits after the apex (doc/sdm.rst gives the exact clock).
That clock is the frame strobe F. Every control unit starts its schedule at F
and the shadow compare set is written at a fixed clock after F. imb_seq
measures the clocks from F to the shadow write and suppresses the write when
it is later than the latency limit (480 clocks by default and at most), so
the compare set of tick k is applied from apex k+1.

Reset
-----

The block has one clock domain and one reset. While the synchronized reset
is asserted, ``o_pready`` is low and no APB transfer is accepted. Every
register returns to its reset value, the coefficient banks return to their
reset contents, and the engines reload their register files. The gate stage
follows its own turn-off order (doc/pwm.rst): outer gates clear in the first
reset clock and inner gates clear one maximum dead time later, and the gate
stage stays in an internal reset until the maximum dead time after the reset
ends. The first frame after reset comes one full sinc3 window after the first
apex.

APB timing
----------

The APB port follows APB4. A write completes in its first access clock.
Every read waits at least one clock, so your host must sample ``o_pready``.
A register read waits because the block registers the address in the setup
clock and selects the read data from the registered address in the first
access clock. A recorder data read waits because the macro returns its word
late in the clock after its read, too late for a chip pin, so the word is
taken into the response flops first. The response ports are driven from
flops, so no combinational path runs from an input port to them.

.. list-table::
   :header-rows: 1
   :widths: 34 10 18 38

   * - Access
     - Wait clocks
     - Completes in
     - Response
   * - Write, to any address
     - 0
     - First access clock
     - ``o_pslverr`` for an unmapped address, or for a pending bank while a
       commit is pending in the access clock. ``o_prdata`` is 0.
   * - Read of a register or of an unmapped address, other than
       ``REC_DATA_LO`` and ``REC_DATA_HI``
     - 1
     - Second access clock
     - The register as it stands in the first access clock. ``o_pslverr``
       and ``o_prdata`` 0 for an unmapped address.
   * - Read of ``REC_DATA_LO`` or ``REC_DATA_HI``
     - 1
     - Second access clock
     - The record that the macro returns for a read in the setup clock.
   * - Read of ``REC_DATA_LO`` or ``REC_DATA_HI`` whose setup clock writes a
       record
     - 2
     - Third access clock
     - The record that the macro returns for a read in the first access
       clock, after the write.
   * - Any transfer in its access phase while the reset is asserted
     - Until the reset ends
     - First clock after the reset, the second for a recorder data read
     - Answered against the reset state.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Base
     - Region
     - Specification
   * - 0x000
     - Global control, status and interrupt
     - doc/regs.rst
   * - 0x080
     - Sequencer
     - doc/seq.rst
   * - 0x100
     - Measurement
     - doc/sdm.rst
   * - 0x180
     - PWM and gate stage
     - doc/pwm.rst
   * - 0x200
     - Protection
     - doc/prot.rst
   * - 0x280
     - Outer loop configuration
     - doc/outer.rst
   * - 0x300
     - Fault recorder
     - doc/regs_rec.rst
   * - 0x400
     - imb_sync coefficient bank, pending copy
     - doc/sync.rst
   * - 0x500
     - imb_cc coefficient bank, pending copy
     - doc/cc.rst
   * - 0x600
     - imb_outer coefficient bank, pending copy
     - doc/outer.rst
   * - 0x700
     - imb_mod coefficient bank, pending copy
     - doc/mod.rst
   * - 0x800 to 0xBFF
     - Active copies of the four banks, read only
     - doc/regs.rst

.. include:: regs_glb.rst
.. include:: regs_seq.rst
.. include:: regs_sdm.rst
.. include:: regs_pwm.rst
.. include:: regs_sync.rst
.. include:: regs_cc.rst
.. include:: regs_mod.rst
.. include:: regs_prot.rst
.. include:: regs_outer.rst
.. include:: regs_rec.rst

Collisions
----------

Where two requests meet on one register or resource in the same clock, the
outcome is fixed as below. The unit pages give the full rules.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in the same clock or window
     - Outcome
   * - Host write to a pending bank while a commit is pending, including the
       apex clock that applies it
     - PSLVERR, no state change. The apex copies the bank as it stood at the
       commit request (doc/regs.rst).
   * - Second commit request before the first is applied
     - Merged into the pending one. One copy, one ``COMMIT_APPLIED`` event.
   * - Commit pending while the stage is tripped
     - Applied at the next apex as usual.
   * - Commit that changes ``k_ff`` of imb_cc while the gates are on
     - In the first tick after the apex, each current-controller integrator
       moves by the old minus the new ``k_ff`` times the grid voltage of its
       sequence, so the applied voltage does not step (doc/cc.rst).
   * - Commit that changes ``k_ff`` with the gates off, or in the tick of a
       trip
     - The integrators are preset with the new ``k_ff``. The gates enabled
       at the next frame start from that preset.
   * - Commit that changes ``k_d`` or ``c_f`` of imb_cc
     - Used from the first tick after the apex, and no integrator moves. While
       ``c_f`` matches the filter capacitor the damping term carries no
       fundamental, so a new ``k_d`` does not step the applied fundamental
       voltage (doc/cc.rst).
   * - Auto-offset result and a host write to the same pending offset word
     - The host value goes to the pending copy and the offset to the active
       copy.
   * - Auto-offset result and a host write to another word
     - Both take effect.
   * - Auto-offset result in the apex clock of a pending commit
     - The offset goes to both copies of its word. Every other word is copied
       from the pending copy.
   * - Shadow write in the apex clock
     - Lands in the shadow set and is used from the next apex. A write in the
       clock before the apex is used from this apex (doc/pwm.rst).
   * - Two shadow writes in one tick
     - The later one is used.
   * - Norm word (OSR) written in the apex clock
     - That apex latches and judges the word before the write. The new word
       is latched, and judged for ``norm_err``, at the next apex and used
       from the window of the apex after it (doc/sdm.rst).
   * - Event and a write of 1 to the same ``GLB_STATUS`` bit
     - The bit stays set.
   * - Write of 1 to ``GLB_STATUS.CUT`` or ``CUT_ILIM`` later in the tick
       whose cut set it
     - The bit clears and stays clear until a later tick cuts, because a
       tick raises each cut event once (doc/regs_glb.rst).
   * - Event or status change during a register read
     - The read returns the register as it stands in its first access clock
       (doc/regs.rst).
   * - Recorder data read whose setup clock writes a record
     - The write goes first, the read waits one more clock with
       ``o_pready`` low and returns the record after the write
       (doc/regs.rst).
   * - Recorder trigger in a record write clock
     - That record is the trigger record (doc/regs.rst).
   * - ``REC_CTRL`` write in the clock in which the recorder enters DONE
     - The write is applied after ``ARM`` clears itself, so ``ARM`` = 1 arms
       the recorder again (doc/regs_rec.rst).
   * - ``ARM`` = 0 reaching the recorder in an apex clock that writes the
       trigger record
     - The record and the trigger are handled first (``TRIG_INDEX`` stored,
       ``REC_TRIGGER`` set), then the recorder goes to IDLE
       (doc/regs_rec.rst).
   * - ``REC_CTRL`` write of ``ARM`` = 1 and ``TRIGGER`` = 1 while the
       recorder is IDLE
     - The recorder is armed and the trigger is ignored, because the
       recorder is still IDLE when it sees both (doc/regs_rec.rst).
   * - ``REC_SELECT`` or ``REC_PRE`` write whose access clock is a record
       write clock
     - The record of that clock uses the old value, and the next record the
       new one.
   * - Configuration word written while its unit uses it
     - The unit reads the word at the clock that its register table gives.
       imb_prot and ``SEQ_LIMIT.LAT_LIMIT`` use a write from the next clock
       on. imb_pwm and the OSR take it at an apex, and imb_outer at F, so a
       write never changes a word of those units inside a tick.
   * - Several enabled fault sources latching in one clock with none
       latched before
     - Every one is latched, and ``FIRST`` takes the lowest code among them
       (doc/prot.rst).
   * - Host clear in the same clock as a new forbidden gate request
     - The interlock error stays set.
   * - Host clear and a fault event, or a clear and a host trip in one
       ``GLB_CTRL`` write
     - The clear is accepted unless a measured or external source is
       active, and the event is latched again after it (doc/prot.rst).
   * - Host clear while the interlock error or the trip input is active
     - Accepted. Neither source latches in the clock of the clear.
   * - Latency limit written above 480
     - Stored as 480 (doc/seq.rst).
   * - CORDIC requests of imb_sync and imb_mod
     - Never meet. Each owns fixed slots in the slot table, and an assertion
       fails on a request outside its own slot (doc/cordic.rst).
   * - APB transfer in its access phase when the reset starts
     - Waits with ``o_pready`` low and completes against the reset state in
       the first clock after the reset ends, a recorder data read in the
       second.

Observation points
------------------

The testbench may tap the following signals to log each tick. Paths are
relative to the ``imb_top`` instance. The control datapath harness
instantiates ``imb_ctrl`` as ``u_ctrl`` so the same paths apply below it.

.. list-table::
   :header-rows: 1

   * - Path
     - Sampled
     - Content
   * - ``u_ctrl.i_start``, ``u_ctrl.i_frame``
     - at F
     - Frame strobe, raw words and the normalisation they were decimated with
   * - ``u_ctrl.i_run``, ``u_ctrl.i_outer_phase``, ``u_ctrl.i_t_half``
     - at F
     - Run state, outer-loop phase and half period
   * - ``u_ctrl.i_tripped``
     - at F and in every clock in which it changes
     - Trip state, which imb_outer latches at F
   * - ``u_ctrl.i_sync_coef``, ``u_ctrl.i_cc_coef``, ``u_ctrl.i_mod_coef``,
       ``u_ctrl.i_outer_coef``
     - at F
     - Active coefficient banks
   * - ``u_ctrl.i_outer_cfg``
     - at F
     - Outer-loop configuration words
   * - ``u_ctrl.o_outer_exp``
     - at F
     - Current references that imb_cc reads in the tick
   * - ``u_ctrl.u_sync.u_eng.o_reg``, ``.o_flags``
     - in the clock of ``u_ctrl.o_sync_done``
     - imb_sync register file and engine flags
   * - ``u_ctrl.u_cc.u_eng.o_reg``, ``.o_flags``
     - in the clock of ``u_ctrl.o_cc_done``
     - imb_cc register file and engine flags
   * - ``u_ctrl.u_mod.u_eng.o_reg``, ``.o_flags``
     - in the clock of ``u_ctrl.o_mod_done``
     - imb_mod register file and engine flags
   * - ``u_ctrl.u_outer.u_eng.o_reg``, ``.o_flags``
     - in the clock of ``u_ctrl.o_outer_done``
     - imb_outer register file and engine flags, in the ticks it runs
   * - ``u_ctrl.o_outer_stat``
     - at the next F
     - Supervisor state and the outer ticks spent in it
   * - ``u_ctrl.o_sup_trip_evt``, ``u_ctrl.o_sup_change_evt``
     - every clock from F to the next F
     - Supervisor events of the tick
   * - ``u_ctrl.o_shadow_req``, ``u_ctrl.o_shadow``, ``u_ctrl.o_cmp_sat``
     - at the shadow request
     - Compare values, levels and the compare saturation flag
   * - ``u_ctrl.o_sync_flags``
     - at ``u_ctrl.o_sync_done``
     - Lock, phase jump, loss of sync and frequency clamp
   * - ``u_seq.o_stat``
     - any time
     - Last and maximum latency, overrun count
