Design review
=============

The plan was reviewed before design work started (rows 1 to 11), and a second
set of cases was raised against the plan later (rows 12 to 16). Each row gives the failing case, its
severity, the fix that is now part of the specification, and the test or run
that covers it. A row whose unit is not built yet names the test that the
test plan holds for it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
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
     - Not built yet (imb_prot). Test plan: ``o_trip`` looped to ``i_trip_n``,
       trip, clear and restart.
   * - 6
     - Values carried over from tick k-1 have their valid bits cleared at F(k),
       so every read check fails. Decoupling read omega before imb_sync wrote
       it, and the first tick after reset is undefined.
     - medium
     - Tick-crossing values have a next and a current copy, each with its own
       valid bit and reset value. Decoupling uses omega(k-1).
     - Valid-bit assertions in imb_sync, imb_cc and imb_mod in every test;
       first tick after reset compared with the model in
       ``make test-ctrl_random`` and ``make test-top_profile``
   * - 7
     - In an unbalanced sag with V+ 0.6, V- 0.3 and a negative-sequence gain of
       2, Iq+ 0.6 and Id+ 0.8 fill Imax and I- adds 0.6, so the peak phase
       current reaches 1.6 Imax.
     - high
     - The limit bounds the sum of the sequence magnitudes. Reactive parts are
       scaled together first and the active part gets the remainder.
     - Not built yet (imb_outer). Test plan: unbalanced sag with a phase jump
       and a non-zero negative-sequence gain, peak current within Imax.
   * - 8
     - The supervisor enters TRIP and has no exit, and the overrun latch
       likewise, so a host clear is refused for ever.
     - medium
     - Internal state sources reach imb_prot as events. The supervisor leaves
       TRIP when imb_prot is cleared.
     - Partly built: the overrun latch clears on a host clear
       (``make test-seq``, ``+case=clear``). imb_prot and the supervisor are
       not built yet.
   * - 9
     - The 1/Vp CORDIC slot starts at F, before the calibrated Vp is written,
       so it divides by the previous tick's link voltage.
     - low
     - The reciprocal slots start after the step that writes Vn.
     - Slot assertions in imb_cordic; model comparison on a falling DC link in
       ``make test-top_dclink``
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
     - Not built yet (imb_prot). The test plan in doc/prot.rst holds the
       looped-bus and two-stage cases.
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
       tick. The integer model does the same. imb_outer must follow the same
       rule for the DC-link integrator (doc/prot.rst).
     - ``make test-cc`` (``+case=hold``), ``make test-ctrl_random`` (random
       run changes against the model). imb_outer is not built yet.
   * - 15
     - The host writes Kp and Ki and requests a commit, then writes the next
       Kp before the apex. The apex copies the whole pending bank, so a pair
       that was never committed goes into use.
     - medium
     - While a commit is pending, host writes to every pending bank get
       PSLVERR and change nothing. The pending bit is readable in
       ``GLB_COMMIT``.
     - ``make test-regs`` (``+case=commit``), ``make formal``
       (``regs_commit``)
   * - 16
     - With Vp 1.05, Vn 0.95, a 1.0 pu vector and a neutral-point gain of 3.5,
       the zero sequence is clamped on every tick although the line voltages
       are exactly those requested. If that clamp counts as the applied limit,
       the current integrators stop for nothing.
     - medium
     - Only the vector limit and the compare backstop are reported to imb_cc
       as the applied limit.
     - ``make test-mod`` (zero-sequence clamp vectors)
