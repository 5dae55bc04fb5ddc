Design review
=============

The plan was reviewed before design work started (rows 1 to 11), and a second
set of cases was raised against the plan later (rows 12 to 16). Rows 17 to 19
came from a code review of the landed design, and rows 20 to 26 from a review
of the specification of imb_outer, imb_prot, the negative-sequence controller
and the recorder. Rows 27 to 31 come from the review of the control-law change
(vector limit shared by sequence, integrator preset, ``k_ff`` move), and rows
32 to 35 from running that change on the floating-point loop model and the
top-level testbench before it was built. Row 36 comes from the unbalanced
sags with ``K_NEG`` 2.5 on the loop model and at the top level. Rows 37 to
41 come from the review of the feasible-reference change, in which the
positive-sequence references are cut to what the link can give before they
reach the PI, rows 42 and 43 from running that change on the loop model, and
rows 44 and 45 from the top-level cases that still failed once it was built.
Rows 46 to 53 come from the review of the voltage-limit change (the limit
towards the anchor of imb_cc, the rule on the source voltage through a
programmable grid impedance, the outer clamp against an uncut reference),
and rows 54 to 56 from running that change on the top-level testbench.
Row 57 comes from the restart near the PV open-circuit voltage, which
failed its settling bound with the reset DC-link gains, and row 58 from the
port budgets of the unit layouts.
Each row gives the failing case, its severity, the fix and the test or run
that checks it. The fixes are part of the specification. A test of the last
column that fails is on the known-issues list (``dv/known_issues.txt``), and
its row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A leg in P with a dead time of 200 sees a three-clock reset. S1 clears,
       the dead-time counter stops, and S2 falls 40 ns after S1 or is driven
       by a freshly reset sequencer into 0111. A counter that only runs in
       reset also starts from its power-up value.
     - high
     - Outer gates clear at the first reset clock. Inner gates hold and clear
       after the maximum dead time of reset, or the maximum dead time after
       the reset ends. imb_pwm stays in internal reset until then, and the
       release counter is cleared by the reset.
     - ``make test-pwm`` (``+case=reset``: resets of 1, 3, 254 and 1,000
       clocks in every leg state), ``make test-top_reset``, ``make formal``
       (``pwm_top``)
   * - 2
     - The interlock picks a "nearest safe state". From O (0110) a request of
       1110 becomes 1100, which drops S3 and raises S1 in one clock. From 0000
       or 1000, 1100 raises S1 and S2 together.
     - high
     - A forced clock outputs the previous value with both outer bits
       cleared, so no gate rises in it. A sticky error and a trip follow.
     - ``make test-pwm`` (``+case=fault``: forbidden requests into the
       interlock), ``make formal`` (``pwm_lock``: a forced clock never raises
       a gate)
   * - 3
     - With Vp 520 V and Vn 440 V in overmodulation, a limit against the whole
       link puts one phase at -1.09 of its half-link. The compare value clips,
       the applied voltage differs from the limit fed back, the integrators
       wind up and the neutral point drifts.
     - high
     - Limit the vector against Vp + Vn, then clamp the total zero sequence
       into [-Vn - min, Vp - max]. Compare values saturate at the carrier
       with a sticky flag as a backstop. The vector limit and the backstop
       are fed back as the applied limit, the zero-sequence clamp is not
       (row 16).
     - ``make test-mod``, ``make test-top_overmod``
   * - 4
     - OSR changes from 128 to 256 with gains committed for 1/R^3. The bank
       swaps at apex k but window k still used R = 128, so frame k reads 1/8
       of the true value. One gain holding 1/R^3 also keeps only 8 bits of
       mantissa at R = 256.
     - high
     - OSR and its normalisation are one register latched at the apex before
       the window, and the frame carries its normalisation. Offsets are Q12.20
       after normalisation and gains do not depend on R. Auto offset writes
       both copies of its offset in one clock.
     - ``make test-sdm`` (``+case=osr_change``), ``make test-regs``
       (auto offset against a host write), ``make test-top_osr``
   * - 5
     - Two stages share a trip bus. A trips on desat, its ``o_trip`` holds the
       bus, both trip inputs stay active and neither clear is accepted.
     - medium
     - ``o_trip`` is driven by local faults only. The trip input does not block
       a clear and is sampled again after it.
     - ``make test-top_prot_loop`` (``o_trip`` looped to ``i_trip_n``: trip,
       clear and restart), ``make test-top_dual`` (two stages on one bus),
       ``make test-prot`` (``+case=trip_bus``)
   * - 6
     - Values carried over from tick k-1 have their valid bits cleared at F(k),
       so every read check fails. Decoupling read omega before imb_sync wrote
       it, and the first tick after reset is undefined.
     - medium
     - Tick-crossing values have a next and a current copy, each with its own
       valid bit and reset value. Decoupling uses omega(k-1).
     - Valid-bit assertions in imb_sync, imb_cc and imb_mod in every test,
       and the first tick after reset compared with the model in
       ``make test-ctrl_random`` and ``make test-top_profile``
   * - 7
     - In an unbalanced sag with V+ 0.6, V- 0.3 and a negative-sequence gain of
       2, Iq+ 0.6 and Id+ 0.8 fill Imax and I- adds 0.6, so the peak phase
       current reaches 1.6 Imax.
     - high
     - The limit bounds the sum of the sequence magnitudes. Reactive parts are
       scaled together first and the active part gets the remainder.
     - ``make test-outer`` (``+case=limit``), ``make test-model_outer``, and
       ``make test-top_nseq_limit`` (unbalanced sag with a phase jump and a
       negative-sequence gain of 2.5)
   * - 8
     - The supervisor enters TRIP and has no exit, and the overrun latch
       likewise, so a host clear is refused for ever.
     - medium
     - Internal state sources reach imb_prot as events. The supervisor leaves
       TRIP when imb_prot is cleared.
     - ``make test-seq`` (``+case=clear``), ``make test-prot``
       (``+case=sources``), ``make test-outer`` (``+case=supervisor``),
       ``make test-top_sup_trip`` (supervisor trip, clear and restart)
   * - 9
     - The 1/Vp CORDIC slot starts at F, before the calibrated Vp is written,
       so it divides by the previous tick's link voltage.
     - low
     - The reciprocal slots start after the step that writes Vn.
     - Slot assertions in imb_cordic, and the model comparison on a falling
       DC link in ``make test-top_dclink``
   * - 10
     - Bit-exact runs take 24.5 M clocks and a sag matrix about 300 M clocks,
       which fills the CI time on two cores before anything else runs.
     - high
     - Random runs go through a harness of the control datapath, the whole
       chip runs the profile and overshoot tests, and the plant is stepped
       once per modulator bit.
     - ``make test`` wall time in the README
   * - 11
     - With one shift per accumulation and a state near 1.0 in the sum,
       omega_base Ts keeps 11 bits and Ts keeps 3 bits. Add, shift, round,
       saturate and clamp in series also risk the 12.5 ns clock.
     - medium
     - Each product has its own shift and rounding at the end of the multiply
       stage. Stage 3 only adds, saturates and clamps.
     - ``make test-eng``, ``make synth-eng``
   * - 12
     - A stage's own ``o_trip`` drives a trip bus that returns to its
       ``i_trip_n``. After a desat fault is released, the host clear is
       refused because the trip input is active, so ``o_trip`` stays high and
       only a chip reset ends it. Two stages with local faults lock each
       other in the same way.
     - high
     - The trip input never blocks a clear. After a clear the gates stay off
       for a bus settling time, then the input is sampled again and trips the
       stage if the bus is still held (doc/prot.rst).
     - ``make test-top_prot_loop``, ``make test-top_dual``, ``make test-prot``
       (``+case=trip_bus``)
   * - 13
     - The isolator delay puts the returned modulator clock edge next to a
       system clock edge. With jitter, one bit is seen a clock late and the
       next on time, so a bit lasts three clocks and the last channels of the
       four-clock rotation lose or repeat a bit (about 2 % of full scale at
       OSR 32).
     - high
     - Captured words enter a two-entry queue read by a steady four-clock
       channel rotation. Spacings of three to five clocks neither lose nor
       repeat a bit, and anything outside aborts the window.
     - ``make test-sdm`` (``+case=jitter``)
   * - 14
     - With the gates off the grid current is still the capacitor current,
       so the current integrators wind up by about 1 pu in 0.25 s, and the
       first start applies a badly wrong voltage. The DC-link integrator
       winds up in the same way during a long precharge.
     - high
     - Every imb_cc integrator is held at its reset value while ``run`` is
       low (gates disabled or tripped) and released on the first enabled
       tick. The integer model does the same, and imb_outer follows the same
       rule for the DC-link integrator (doc/outer.rst).
     - ``make test-cc`` (``+case=preset``), ``make test-outer``
       (``+case=hold``), ``make test-ctrl_random`` (random run changes against
       the model), ``make test-top_outer_precharge``
   * - 15
     - The host writes Kp and Ki and requests a commit, then writes the next
       Kp before the apex. The apex copies the whole pending bank, so a pair
       that was never committed goes into use.
     - medium
     - While a commit is pending, host writes to every pending bank get
       PSLVERR and change nothing. The pending bit is readable in
       ``GLB_COMMIT``.
     - ``make test-regs`` (``+case=commit``), ``make formal``
       (``regs_commit``), ``make test-top_apb`` (at the pins, up to the apex
       clock)
   * - 16
     - With Vp 1.05, Vn 0.95, a 1.0 pu vector and a neutral-point gain of 3.5,
       the zero sequence is clamped on every tick although the line voltages
       are exactly those requested. If that clamp counts as the applied limit,
       the current integrators stop for nothing.
     - medium
     - Only the vector limit and the compare backstop are reported to imb_cc
       as the applied limit.
     - ``make test-mod`` (zero-sequence clamp vectors)
   * - 17
     - At the vector limit with both current integrators frozen, the d-axis
       current drifts to -0.5 pu and recovery takes 85 ticks, so the
       top-level windup test fails.
     - high
     - Back-calculation anti-windup against the applied voltage on every axis
       of both sequences, with the vector scale fed back by imb_mod.
     - ``make test-top_windup`` with its bounds unchanged, which fails with
       the cut of rows 37 to 42 (known issue)
   * - 18
     - The APB read multiplexer is combinational from ``i_paddr`` to
       ``o_prdata``. After global routing this path misses 80 MHz by 1.5 ns.
     - high
     - Read data is registered, so the access phase drives ``o_prdata`` from
       a flop. Selecting it in the setup phase still left a path from
       ``i_paddr`` through the read multiplexer, which missed slow-corner
       setup by 14 ps in the layout of imb_regs. The address is now
       registered in the setup clock and the read data selected from it in
       the first access clock, so a register read has one wait state.
     - ``make synth`` and ``make pnr`` (port-to-port timing), ``make
       test-regs``, ``make test-top_apb`` (wait states at the pins)
   * - 19
     - Every engine holds a 64 x 32 flop register file. These are 6,144 of the
       chip's 10,741 flops, although the schedules use 36 to 48 registers.
     - medium
     - Each engine instance sizes its register file to its own schedule.
     - ``make synth`` (area per unit)
   * - 20
     - The testbench logs ``i_tripped`` and the outer-loop configuration at F,
       but imb_outer reads them in its evaluation clock S (F+159, and
       ``OUTER_RAMP`` also in F+160). With the supervisor in TRIP, a host
       clear accepted at F+40 of an outer tick makes the unit see
       ``i_tripped`` low and return to NORMAL, while the model replays the
       logged 1 and stays in TRIP. A write at F+100 that raises
       ``OUTER_SAG_ENTER`` above ``|V+|`` gives SAG in the unit and NORMAL in
       the model in the same way.
     - medium
     - Fixed. imb_outer latches ``i_tripped`` and its configuration words
       at F together with ``run_r``, as imb_cc and imb_mod latch their own
       inputs, so the logged values are the ones the unit uses.
     - ``make test-outer`` (``+case=supervisor``: a clear at F+40 and a
       threshold write at F+100 take effect at the next F),
       ``make test-ctrl_random`` (host clears and configuration writes
       between F and S of random outer ticks), ``make test-model_compare``
       (a clear inside a tick leaves the supervisor in TRIP until the next
       F), ``make test-top_sup_trip``
   * - 21
     - With ``OUTER_RAMP`` = 0 the ramp divide gets N = D = 0 in the single
       RECOVERY tick and returns 65536. That tick has w = 1 and takes the
       normal reactive reference with no negative sequence. With
       ``OUTER_RAMP`` = 1 the same tick has w = 0 and keeps ``iq_hold`` and
       ``K_NEG`` times v-dq, although the page says that 0 behaves like 1.
     - low
     - Fixed. In RECOVERY the helper divides by the larger of
       ``OUTER_RAMP`` and 1, in the RTL and in the model.
     - ``make test-outer`` (``+case=supervisor``, ``OUTER_RAMP`` of 0 and 1
       with a negative-sequence gain, compared tick by tick with the model)
   * - 22
     - The shadow load is checked only against F, never against the next
       apex. With T_HALF 512 and OSR 42, whose 504-clock window fits in the
       half period, F trails the apex by 252 clocks plus a few. The load at
       F+261 then comes at least one clock after the next apex, so every duty
       is applied one tick late while imb_seq reports a latency of 261 and no
       overrun. When F trails the apex by more than 264 clocks, the next copy
       of imb_outer (complete at F+247) misses its apex too.
     - medium
     - Fixed. imb_seq counts an apex in any clock from F to the load as a
       late overrun and holds ``o_shadow_wr`` low in an apex clock. The
       sequencer page states which pairs of T_HALF and OSR keep the load
       before the next apex (T_HALF at least the delay of F plus the latency
       limit and one clock).
     - ``make test-seq`` (``+case=apex`` and the port-level checker),
       ``make formal`` (``seq_overrun``, unbounded), ``make test-top_osr``
       (``+case=osr_short``: T_HALF 512 with one window at OSR 42 between
       windows at OSR 32, because a steady OSR 42 breaks the decimator rule
       of doc/sdm.rst and gives no frame)
   * - 23
     - After a reset the trip input is ignored for the reset value of
       ``SETTLE`` (64 clocks), whatever the host had set. On a board whose
       trip-bus loop takes 80 clocks, with ``SETTLE`` set to 200, a
       three-clock reset while ``o_trip`` is high lowers ``o_trip`` in its
       first clock. The trip input counts again about 67 clocks later, while
       the echo holds the bus low until about clock 83, so the stage latches
       ``FLT_TRIP_IN`` on its own echo.
     - low
     - Fixed. After a reset the trip input is ignored and the gates are
       blocked for 65,535 clocks (0.8 ms), the longest ``SETTLE``. This
       costs nothing in service, because ``GATE_EN`` is 0 after a reset, but
       the gates can be enabled 0.8 ms after a reset at the earliest.
     - ``make test-prot`` (``+case=reset``: a three-clock reset while tripped
       on an 80-clock looped bus with ``SETTLE`` 200), ``make
       test-top_prot_loop``, ``make test-top_dual``
   * - 24
     - After a fault the recorder is in DONE and ``REC_CTRL`` still reads
       ``ARM`` = 1. A driver that clears ``TRIG_SUPERVISOR`` by a
       read-modify-write of the whole word writes ``ARM`` = 1 with byte 0
       strobed, which arms the recorder again. ``NEXT``, ``WRAPPED`` and
       ``TRIG_INDEX`` return to 0 and the next apex overwrites position 0, so
       the captured fault can no longer be read in order.
     - low
     - Fixed. ``ARM`` clears itself when the recorder enters DONE. A
       read-modify-write then writes ``ARM`` = 0, which only moves DONE to
       IDLE and keeps the ring, and arming again takes a deliberate write of
       ``ARM`` = 1. A write in the clock that enters DONE is applied after
       the clear.
     - ``make test-rec`` (``arm`` case), ``make test-regs``
   * - 25
     - The recorder is ARMED with ``TRIG_FAULT`` set and sees an ``ARM`` = 0
       write in an apex clock that also carries a fault event. The apex is
       handled in the old state, so that record is the trigger record and the
       state would become TRIGGERED, while the write takes it to IDLE. The
       final state, ``TRIG_INDEX`` and the ``REC_TRIGGER`` event are not
       defined for this clock.
     - low
     - Fixed. The record and the trigger of that clock are handled in the
       old state (``TRIG_INDEX`` stored, ``REC_TRIGGER`` raised), then
       ``ARM`` = 0 takes the state to IDLE. The collision tables of the
       interface and recorder pages have this row.
     - ``make test-rec`` (``arm`` case, which repeats until the write meets
       a trigger record)
   * - 26
     - The modulator page says that r36 to r63 are unused and stay zero, which
       describes a 64-entry register file, although the schedule uses only r0
       to r35. The 28 extra entries cost 896 flops against the sizing rule of
       row 19, and the width of the logged ``u_mod.u_eng.o_reg`` is left open.
     - low
     - Fixed. ``MOD_N_REGS`` = 36 in the RTL, stated on the page like
       ``CC_N_REGS`` and ``OUTER_N_REGS``.
     - ``make synth`` (area per unit), ``make test-mod``
   * - 27
     - Night start on the bare capacitor. The link sits at the rectified line
       peak, VLIM is about 1.00 pu, and a 0.5 pu capacitive set-point raises
       d to 1.07 pu. A plain d priority clamps d at 1.00 and cuts q to 0, so
       no active current flows, the link never charges and drains to a DC
       undervoltage trip.
     - high
     - A q request that draws active power into the link keeps up to the
       ``RESERVE`` word of the modulator bank, and d is cut instead.
     - ``make test-mod`` (reserve cases), ``make test-top_start_bare``,
       ``make test-top_sag_bare``, and ``make test-model_ride`` (night
       start), which fails on cases of other rows (known issue)
   * - 28
     - Unbalanced sag, phase a at 0.3 pu, VLIM 1.10 pu, 1.0 pu capacitive. In
       the positive frame v- turns 2.25 degrees a tick, the total d reaches
       VLIM in about 30 of every 160 ticks, and a d priority on the total
       forces q to 0 there, opening the active loop and half the damping.
     - medium
     - The damping bound and the negative-sequence share are taken from VLIM
       first. The d priority acts on the positive vector against the rest,
       VLIM+, and a radial limit of the total stays as a backstop.
     - ``make test-mod`` (both sequences at the limit), ``make
       test-top_nseq_recover``
   * - 29
     - After the sag of row 28 the negative integrators hold 0.117 pu. A
       positive d that stays at the limit would keep them frozen and drive
       about 0.09 pu of negative-sequence current into a balanced grid for as
       long as the limit lasts.
     - medium
     - The negative integrators hold only in ticks in which the radial
       backstop acted, or the compare backstop acted while the error pushes
       the same way as the output.
     - ``make test-cc`` (backstop hold), ``make test-top_nseq_recover``
   * - 30
     - Test lengths set from a measured simulation speed shorten the sag and
       the recovery, so a case that would trip late on its voltage-time
       envelope, or whose link recovers slowly, passes because the run ends
       first.
     - medium
     - Every run length is fixed in the testbench page from the envelope and
       the recovery bounds. The budget is met by simulation speed and the
       size of the matrix only.
     - Run-length table of the testbench page, ``make test`` wall time and
       CPU-minutes in the README
   * - 31
     - The stage exports 1 pu with ``k_ff`` 0.5, so the d integrator holds
       about 0.5 pu. A commit of ``k_ff`` 1.0 makes the d request 1.5 pu at
       the next apex, the limit cuts q to 0 and the export stops until the
       integrator unwinds.
     - medium
     - In the first tick after a swap that changes ``k_ff``, each integrator
       moves by (old - new) ``k_ff`` times its v-dq. A change of ``k_d`` no
       longer moves the fundamental of the damping term, because that term
       carries no fundamental (row 33).
     - ``make test-cc`` (``+case=gain``), ``make test-top_kff_commit``
   * - 32
     - A step of the active-current reference puts ``kp`` ed into d. Once d
       reaches VLIM+, a d priority over the whole of d cuts q to nearly
       zero, so id cannot follow, ed grows and d stays clipped. With a PV
       link the stage then imports, and on the loop model the link runs to
       2.1 kV after every sag. With the law of rows 27 and 28 alone, 2 of
       the 26 cases of the loop model pass.
     - high
     - d keeps its priority only up to the grid voltage (the positive d
       voltage of imb_sync). Then q is cut, and d above that floor gets what
       is left: ``floor = min(max(d, 0), max(v+d, 0), sqrt(VLIM+^2 -
       q_keep^2))``, ``q' = sign(q) min(|q|, sqrt(VLIM+^2 - floor^2))``,
       ``d' = clamp(d, sqrt(VLIM+^2 - q'^2))``.
     - ``make test-mod``, ``make test-top_sag``, and ``make
       test-model_ride``, which fails on cases of other rows (known issue)
   * - 33
     - The damping term ``k_d`` (ig - ic) carries the capacitor current at the
       fundamental, 0.1 pu at ``k_d`` 2.0, which the preset does not contain
       and which the share of row 28 takes from VLIM+ on every tick.
     - medium
     - The damping term adds ``j omega C_F (v+ab - v-ab)`` before ``k_d``, so
       only the resonance remains. ``C_F`` is a word of the imb_cc bank, and
       imb_sync exports its sequences in alpha-beta.
     - ``make test-cc`` (``damping`` case) and ``make test-model_ride``, which
       fails on cases of other rows (known issue)
   * - 34
     - In a positive-sequence transient the DDSRF cross terms swing the
       proportional part of v- by up to 0.4 pu, and the share of row 28 takes
       all of it from VLIM+.
     - medium
     - The negative-sequence share is the magnitude of v- without its
       proportional term (``vbase_nd``, ``vbase_nq`` exported by imb_cc). The
       radial backstop still bounds the total.
     - ``make test-cc`` (``bases`` case), ``make test-mod``, and ``make
       test-model_ride``, which fails on cases of other rows (known issue)
   * - 35
     - The testbench plant tied the star point of the filter capacitors, the
       leg neutral and the grid neutral together in its equations, although
       the testbench page calls the star point floating. An unbalanced sag
       then drove up to 1.1 pu of zero-sequence current that no controller
       sees, on top of the phase current and with the gates off.
     - high (testbench)
     - The plant removes the zero sequence of the capacitor voltages and of
       the grid source from the filter currents, as the three-wire circuit
       has no return path.
     - ``make test-top_jump_a3b7_k0``, ``make test-top_jump_a1_k0``, ``make
       test-top_nseq_zero``
   * - 36
     - Phase a sags to 0.1 pu with a 25 degree jump at SCR 6, ``K_NEG`` 2.5.
       The negative-sequence reference, in phase with v-dq, exports 0.19 pu
       of active power in that sequence and leaves 0.08 pu of id+. When the
       grid returns, the reference follows the V- that the stage's own
       current sets up on the grid impedance, ``|I-|`` reaches 1.8 pu, id+
       falls to -1.8 pu and the link charges to 2,122 V, where a voltage
       channel saturates and the stage trips.
     - high
     - The reference is v-dq turned by -90 degrees, ``id- = K_NEG vn_q`` and
       ``iq- = -K_NEG vn_d``. The stage absorbs negative-sequence reactive
       power, which lowers ``|V-|``, and carries no active power in that
       sequence. ``|I-|`` and the limit are unchanged.
     - ``make test-outer``, ``make test-top_jump_a1_kneg``, ``make
       test-top_jump_a3b7_kneg``, ``make test-top_nseq_limit``, and ``make
       test-model_ride``, which fails on cases of other rows (known issue)
   * - 37
     - Phase a sags while the stage exports 1 pu. The proportional path
       supplies V- within a few ticks, so a limit taken from the applied
       vectors falls to 0.77 pu while the filtered v+d still reads 0.93 pu.
       The cut turns the difference into current at 1/X and commands about
       1.5 pu of absorbing current for about 130 ticks against the capacitive
       curve, and about 3.7 pu in a tick of the radial backstop.
     - high
     - VLIM' is built from slow quantities only: the link of the frame, the
       filtered ``|v-dq|`` (``k_vn_lpf``), the static damping allowance
       ``v_damp`` and the margin ``v_margin``. The result is bounded by
       ``IMAX - |I-|`` with the flag ``cut_ilim``, and the vector limit of
       imb_mod does the rest. imb_outer takes the active remainder from its
       new reactive reference plus the cut, so the references of a sag onset
       stay within IMAX and set no cut (row 43).
     - ``make test-top_cut_sag1ph`` (with row 45), ``make test-cc``
       (``+case=cut``), and ``make test-model_ride`` (``cut_sag1ph``), which
       fails on cases of other rows (known issue)
   * - 38
     - At night on the bare capacitor the droop asks for more than IMAX of
       capacitive current. imb_outer gives all of IMAX to iq, the active
       remainder is zero and the link drains with the losses. The cut then
       lowers iq while imb_outer still limits with the uncut value, and the
       stage trips on DC undervoltage.
     - high
     - Reactive priority keeps an import floor ``i_floor`` for the DC-link
       loop, the active remainder is taken from the delivered reactive
       current, and the DC-link integrator and the recovery ramp hold in the
       direction of a cut.
     - ``make test-top_cut_night``, ``make test-outer`` (``+case=cut``,
       ``+case=floor``), and ``make test-model_ride`` (``cut_night``,
       ``cut_night_floor``), which fails on cases of other rows (known issue)
   * - 39
     - The grid is at 1.1 pu and VLIM' at 1.07 pu while the stage exports
       1 pu. A cut that keeps iq and gives id the rest throws away two thirds
       of the export, where 0.27 pu of absorbing current keeps 0.96 pu of it
       within IMAX.
     - medium
     - The cut scales v* radially onto VLIM', which gives the achievable
       current nearest to the reference.
     - ``make test-top_cut_highgrid``, which fails (known issue), and ``make
       test-model_ride`` (``cut_highgrid``), which fails on cases of other rows
       (known issue)
   * - 40
     - A night start at zero reference with VLIM near the grid voltage turns
       a margin of 0.05 pu into 0.33 pu of absorbing current at gate enable,
       where the plant needs 0.13 pu, and defeats the inrush-free start.
     - medium
     - The margin is stated as the current it costs, ``v_margin / x_dec``,
       and kept near 0.1 pu. The expected current of the test includes it.
     - ``make test-top_cut_start`` and ``make test-model_ride``
       (``cut_start``), which fails at 0.147 pu against 0.140 pu (known
       issue)
   * - 41
     - The grid returns with a 20 degree jump, and v+q is 0.34 pu before the
       PLL catches up. A cut that keeps the sign of id and ignores v+q finds
       nothing to cut, and the vector limit acts for tens of milliseconds.
     - low
     - The cut works on the whole vector, v+q and R included, and takes the
       sign of import or export from the scaled vector. On the loop model the
       v+dq of the DSOGI rises too slowly for the cut to act in more than a
       tick. With row 45 the top-level case has no tick of the radial
       backstop. The model case, which returns with the jump from a sag
       without one, still has 20 such ticks right after the return, where the
       positive vector is at its share and the proportional part of the
       negative sequence goes over (known issue). The top-level test reports
       the ticks with the cut flag after the return and does not require
       them, because in this plant v+q after the jump stays too small for
       the cut to act.
     - ``make test-top_cut_jump20``, and ``make test-model_ride``
       (``cut_jump20``), which fails (known issue)
   * - 42
     - A host reference of -0.8 pu steps into the cut on 2 x 540 V. v+dq
       comes through the DSOGI and lags the filter voltage, which the
       capacitive current lifts through the grid impedance, so the rule first
       allows -0.52 pu against the -0.21 pu it settles at. The current
       reaches -0.52 pu, the vector limit acts for hundreds of ticks and
       id swings by 0.35 pu. The night start oscillates between cut and no
       cut, with the link between 810 and 1,740 V.
     - high
     - The reference follows the cut through a first-order lag, ``k_cut_lag``
       (2^-6) per tick for a step that needs more voltage, four times that
       for a step that needs less and twice that on the return to the
       reference after the cut.
     - ``make test-model_ride`` (``windup``, ``night_start``, ``cut_night``,
       ``cut_highgrid``), whose ``windup`` case fails (known issue), and
       ``make test-top_cut_hold``, which fails (known issue)
   * - 43
     - imb_outer takes the active remainder from the reactive current of its
       current reference copy. At a sag onset its new iq+ is larger, so the
       new references pass IMAX by about 0.001 pu in each outer tick, the
       current bound of imb_cc cuts them and the cut flag is set in the first
       20 ms.
     - low
     - The delivered reactive current is the new iq+ plus the cut of the
       tick.
     - ``make test-model_ride`` (``cut_sag1ph``), which fails on cases of other
       rows (known issue)
   * - 44
     - Q_REF steps to -1.0 pu on a sagging link. In the first outer tick
       imb_cc has not yet cut the new reference, so the active remainder is
       taken from -0.96 pu and the DC-link integrator is clamped from 0.505
       to 0.28 pu. One tick later the cut is seen and the remainder returns
       to about 1 pu, but the integrator has lost the export that the PV
       source needs when it returns, and the link moves away from its
       reference.
     - medium
     - In the outer tick in which iq+, ``|I-|`` or ``IMAX`` steps by more
       than ``REF_STEP`` the integrator is not clamped, only held against
       the cut, and it is clamped from the next outer tick. The references
       carry their outer-tick count, which imb_cc returns with its cut, and
       an assertion checks that a clamp uses the cut of the last outer tick.
       A clamp one outer tick late in every tick passed this case but raised
       the tracking error of ``make test-top_overmod_sag`` to 0.115 pu, so it
       is not used.
     - ``make test-top_outer_overmod`` (link 988.6 V to 1,125.6 V in 400
       ticks), ``make test-top_overmod_sag`` (0.017 pu), ``make test-outer``
       (``skip``)
   * - 45
     - Phase a sags while the stage exports 1 pu with ``K_NEG`` 0. The
       negative-sequence reference is zero, so the current limit of imb_outer
       counts no ``|I-|``, while the negative integrators leave about 0.05 pu
       flowing and the positive current rises above its reference as the
       integrator takes up the fall of v+d. The peak grid current reaches
       1.116 pu against 1.1 IMAX.
     - medium
     - In SAG and RECOVERY the current limit takes ``|I-|`` as the larger of
       its reference and the filtered negative-sequence current that imb_cc
       measures. In NORMAL it keeps the reference alone, because on the loop
       model the measured value there lets the link of the night run at the
       import floor (``cut_night_floor``) rise from 1,294 to 1,554 V.
     - ``make test-top_cut_sag1ph``, ``make test-top_cut_jump20``, ``make
       test-outer``, and ``make test-model_ride`` (``cut_sag1ph``), which fails
       on cases of other rows (known issue)
   * - 46
     - The link steps from 2 x 650 V to 2 x 540 V while the stage exports,
       or the grid sits at 1.1 pu, so v+d lies above VLIM+ although the cut
       of imb_cc has made the reference feasible. The d priority of row 32
       keeps d up to v+d and cuts q to zero, the d integrator holds its
       request above VLIM+ through its error, and the current drifts along
       the limit (0.78 pu from the current of the rule) or the export
       collapses to 0.40 pu. Any rule that does not know where the current
       must settle leaves such a second equilibrium.
     - high
     - Within VLIM+ a positive request outside the circle moves along the
       segment towards the anchor of imb_cc, the steady-state voltage of the
       reference in use, to where the segment leaves VLIM+. An anchor
       outside VLIM+ is first scaled radially onto it, so the applied vector
       does not jump when the anchor crosses the circle. This replaces the
       d priority of row 32 and the import reserve of row 27, since the cut
       carries the import of the DC-link loop. The shadow load moves from
       F+411 to F+398.
     - ``make test-mod`` (segment, scaled-anchor and edge vectors), ``make
       test-ctrl_random`` (latency 398 clocks), and ``make test-top_cut_hold``
       and ``make test-top_cut_highgrid``, which fail (known issue)
   * - 47
     - Phase a sags to 0.2 pu at SCR 6 and clears. A negative-sequence share
       held with a slow fall keeps VLIM' at 0.85 pu, below the 1.0 pu source,
       so the 0.53 pu capacitive recovery reference is cut to 0.53 pu
       absorbing and the PCC falls to 0.91 pu, at the threshold that enters
       SAG again.
     - high
     - VLIM' takes the negative-sequence share from the filtered ``|v-dq|``
       of imb_sync (2^-8 per tick), not from a held share. On the
       floating-point model the unfiltered share of imb_mod fails the
       negative-sequence recovery (0.089 pu of ``|I-|`` at 40 ms against
       0.08), and the link hold rising 2^-12 pu per tick, not the share,
       turned the capacitive reference in 113 ticks. The hold is banded
       (row 49), and no tick is turned.
     - ``make test-top_recover_1ph`` and ``make test-model_ride``
       (``cut_recover``, ``nseq_recover``), which fails on cases of other rows
       (known issue)
   * - 48
     - Q_REF steps at outer tick 400. The clamp of the DC-link integrator in
       that outer tick uses the cut of the references of tick 396, and a
       hold in the first outer tick after a step lands at 404, where the cut
       is fresh. If every change counted, droop would move Iq+ in every outer
       tick and the integrator would never move near the PV open-circuit
       voltage.
     - high
     - In the outer tick in which iq+, ``|I-|`` or IMAX moves by more than
       ``REF_STEP`` (reset 2^-4 pu), the clamp is skipped and the integrator
       only holds in the direction of the cut. imb_cc exports with its cut
       the outer-tick count of the references it cut, and an assertion
       checks that a clamp never uses an older cut.
     - ``make test-top_outer_overmod``, ``make test-top_overmod_sag``,
       ``make test-top_droop``, ``make test-top_outer_windup``, ``make
       test-outer``
   * - 49
     - The stage exports 0.8 pu in an unbalanced sag with the cut acting. A
       VLIM from the link of this frame follows its 3.7 % ripple at 100 Hz,
       so the cut reference swings by 0.38 pu at 100 Hz and the cut flag
       toggles the hold of imb_outer.
     - medium
     - VLIM' takes the link of the previous tick through a banded hold that
       falls at once, rises 2^-14 pu per tick and stays at most 2^-5 pu
       below VLIM. A hold that only rises at a fixed slope follows the
       ripple as a sawtooth with 2^-12 pu per tick (0.040 pu at 100 Hz in
       the reference on the floating-point model) and lets overmodulation
       on a sagging link clear too late with 2^-14.
     - ``make test-top_export_unbal``, which fails (known issue), and ``make
       test-model_ride`` (``cut_export_unbal``, ``overmod_sag``), which fails
       on cases of other rows (known issue)
   * - 50
     - With the cut on the latency path, VLIM' of this frame, two root and
       divide pairs in series and the anchor segment of imb_mod take the
       sample-to-shadow latency to about 465 clocks with 32-bit helpers.
     - medium
     - The cut uses only quantities of the previous tick and the references,
       which are current from the apex, so it runs as a second engine table
       between the apex and the sample (161 steps, at least 208 clocks
       available at OSR 32). The latency is 398 clocks against the 456 of
       the 5 % margin.
     - ``make test-ctrl_random``, ``make test-top_profile`` (latency of
       every tick)
   * - 51
     - The host commits X_g but leaves a separate admittance word at
       1/Z_f. The rule gives 1.08 pu instead of 0.43 pu, the anchor lies at
       1.28 pu outside VLIM+ of 1.13 pu, and the vector limit sets the
       current again.
     - medium
     - The admittance 1/(Z_f + Z_g) is formed by the divide helper of imb_cc
       in every tick from ``r_ss``, ``x_dec``, ``r_g`` and ``x_g``. The bank
       has no admittance word.
     - ``make test-top_cut_zg_commit``, which fails (known issue), ``make test-cc`` (first
       tick after a commit of Z_g alone), ``make test-ctrl_random`` (random
       commits of Z_g alone)
   * - 52
     - The loop gain of the rule on the filter voltage was given as 1.5
       whether or not X_2 was counted, and the relaxation bound left out the
       current loop and the voltage filter, which put a lag gain of 0.25 at
       SCR 3 on the stability boundary.
     - low
     - The lag gain is chosen on the loop model with the DSOGI, the i+
       filter and the current loop inside the loop. Every gain from 2^-1 to
       2^-7 converges at SCR 3 with Z_g 0, and the reset 2^-6 still converges
       at SCR 2 (largest mode radius 0.9939 at SCR 3).
     - ``make test-model_tuning``, ``make test-top_cut_scr3_zg0``, which fails (known issue),
       ``make test-model_ride`` (``cut_hold_zg0_scr3``, which fails, known
       issue)
   * - 53
     - The damping share of imb_mod enters VLIM' at once. At a sag onset it
       is 0.27 pu and in the LC ring of a gate enable 0.5 to 0.8 pu, so on
       the floating-point model the single-phase sag is cut from tick 3, the
       start at zero reference peaks at 0.32 pu and a restart draws 0.75 pu
       of inrush.
     - high
     - The damping share passes a first-order filter with one gain
       (``k_damp_lpf``, reset 2^-5) in both directions, and the filter is
       cleared while the gates are off. A static allowance in its place costs
       0.14 pu of current in every cut and fails the hold on the
       floating-point model.
     - ``make test-top_cut_sag1ph``, ``make test-top_cut_start``, ``make
       test-top_restart_voc``, and ``make test-model_ride``, whose
       ``cut_start`` case fails (known issue)
   * - 54
     - At a gate enable with zero references on a link near the grid peak,
       the filter of ``|v-dq|`` still holds 0.022 pu left from the PLL lock
       while ``|v-dq|`` is 0.004 pu. VLIM' then lies below the source
       voltage, the cut turns the zero reference to 0.385 pu of iq before
       the gates run, and the start draws 0.246 pu against the 0.140 pu of
       the rule.
     - high
     - The filter is loaded with ``|v-dq|`` in every cut after a tick with
       the gates off, as the link hold is loaded with VLIM and the damping
       filter cleared.
     - ``make test-top_cut_start``, ``make test-cc``
   * - 55
     - A frame is missing before the watchdog trips. The cut runs at the next
       apex as well, so the filters and the link hold of VLIM' step twice for
       one tick of the units, and the tick log no longer matches the integer
       model, which steps them once per frame.
     - medium
     - The cut starts only at an apex that follows a frame. The cut of the
       earlier apex stays in force until the next frame.
     - ``make test-top_watchdog`` (model replay)
   * - 56
     - After an overmodulated sag the cut makes the references feasible, so
       the vector limit clears within a few ticks while the cut still acts
       for about 200. A release taken from the vector limit alone judges the
       current against the references of imb_outer, which the current is not
       meant to follow yet (0.269 pu).
     - medium
     - The release of the test needs the cut and the vector limit clear, as
       the floating-point case does. The bounds are unchanged.
     - ``make test-top_overmod_sag`` (0.017 pu) and ``make test-model_ride``
       (``overmod_sag``), which fails on cases of other rows (known issue)
   * - 57
     - A restart after a host trip near the PV open-circuit voltage must
       settle within six time constants of the crossover of the reset
       DC-link gains. With ``KP_DC`` 1.0 and ``KI_TS_DC`` 0.020 the link is
       still 5.1 % above its reference 406 ticks after the clear, against
       296 ticks. Gains raised to 1.3 and 0.120 settle it, but on the bare
       capacitor the integrator then winds up on the link spike at the end
       of a sag, and the link falls to 845.5 V and trips on DC undervoltage.
     - high
     - Reset gains 1.3 and 0.120 (bound 189 ticks), and in SAG and RECOVERY
       the integral gain is ``KI_TS_DC`` shifted right by three. This
       deviates from the architecture, which gives the DC-link PI one gain
       set in every state.
     - ``make test-top_restart_voc`` (within 2 % from tick 143),
       ``make test-top_sag_bare`` (lowest link 902 V), ``make test-outer``
       and ``make test-model_outer``
   * - 58
     - A recorder data read drove ``o_prdata`` straight from the macro. The
       macro returns its word 6.42 to 6.56 ns after its clock at the slow
       corner, so with the 3.0 ns output delay of the chip pin the read
       multiplexer, the buffers and the wires had about 0.4 ns after a
       clock insertion of 1.1 ns, less than the clock tree of imb_regs
       alone takes.
     - high
     - The word is taken into the response flops of imb_regs in the first
       access clock, so a recorder data read waits one clock (two after a
       record write) and ``o_prdata`` comes from flops for every read. No
       flop is added.
     - ``make test-regs``, ``make test-rec``, ``make test-top_rec_read``
       (wait states at the pins), ``make pnr PNR_UNITS=imb_regs``
