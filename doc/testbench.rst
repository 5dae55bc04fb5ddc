Top-level testbench
===================

The top-level testbench closes the loop around ``imb_top``. The chip drives a
switched model of the NPC power stage through its gate pins, twelve
sigma-delta modulator models measure the plant through isolator delays, and
an APB host configures and polls the chip. Beside the loop, a gate monitor
checks every clock of ``o_gate``, a reference decimator checks every raw frame,
and a tick logger writes the observation points of every tick to a file that
the integer model replays. Everything is module-based SystemVerilog with tasks,
written from the documents in ``doc/`` and the packages, without the RTL
bodies.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module (``dv/tb``)
     - Job
   * - ``imb_tb_top``
     - Test top: the chip, the models below, the test cases and the run
       watchdog. File list ``imb_tb_top.f``.
   * - ``imb_tb_apb_host``
     - APB4 host with the tasks ``write``, ``write_strb``, ``read`` and
       ``read_expect``.
   * - ``imb_tb_sdm_bank``, ``imb_tb_sdm_model``
     - Twelve second-order modulators behind forward and return isolators.
   * - ``imb_tb_plant``
     - NPC legs, split DC link, LCL filter, Thevenin grid and sag generator.
   * - ``imb_tb_gate_mon``
     - Gate-driver monitor.
   * - ``imb_tb_sinc3``
     - Reference sinc3 decimator on the modulator pins.
   * - ``imb_tb_tick_log``
     - Tick logger and latency check.
   * - ``imb_tb_pkg``, ``imb_tb_wall.cpp``
     - Per-unit bases, scaling, failure reporting and the wall clock.
   * - ``imb_tb_selftest``
     - Self-test of the models without the chip (``make test-tb_selftest``).

A failed check prints ``ERROR``, the message and ``TEST FAILED`` and calls
``$fatal``. A run that reaches its end prints the simulated clocks, the wall
time and ``TEST PASSED``.

Start-up
--------

Every case starts with a reset of 20 clocks and an APB read of the ID word in
the first clock after it. At the first frame after that reset the grid source
is turned to the angle that the PLL starts from, so the PLL does not have to pull in from a
random phase. Cases that need a locked PLL then poll ``GLB_STAT.LOCKED``
every 10 frames (at most 2,000 frames), write ``CLEAR`` and ``GATE_EN``, and
check ``GLB_STAT.RUN``.

With the reset bank the current controller starts with its integrators at
zero and feeds forward half of the grid voltage, so the first ticks with the
gates on leave about -0.5 pu of d-axis current, which the reset integral gain
removes with a time constant of about 1,000 ticks. Cases that measure the
loop therefore settle the integrators first: they raise ``ki_ts`` sixteen
times for 250 ticks, then write the reset value back and commit. Every
commit is followed by polling ``GLB_COMMIT.PENDING`` until it clears, because
the pending banks refuse writes until the commit has been applied.

Plant
-----

The plant works in volts, amperes and seconds on the bases of the
specification: 1 MVA, 690 V line to line, 50 Hz, so 1 pu is 563.4 V peak phase
voltage, 1,183 A peak current and 0.4763 ohm. It is stepped once per
modulator bit, every four clocks (50 ns). The gates are sampled in every clock,
so an edge inside a step is applied for its exact number of clocks, and each
leg voltage is the average over the four clocks of the step.

.. list-table:: Plant defaults (variables of ``u_plant``)
   :header-rows: 1

   * - Element
     - Default
     - Variable
   * - Converter-side inductor L1
     - 0.10 pu, 0.005 pu series resistance
     - ``l1_pu``, ``r1_pu``
   * - Filter capacitor Cf (star, star point floating)
     - 0.05 pu
     - ``cf_pu``
   * - Grid-side inductor L2
     - 0.04 pu, 0.005 pu series resistance
     - ``l2_pu``, ``r2_pu``
   * - Grid impedance
     - 1/SCR pu at X/R 10, SCR 6 (0 gives a stiff grid)
     - ``scr``, ``x_over_r``
   * - Grid source
     - 1.0 pu, 50 Hz, positive sequence, phase a = cos(theta)
     - ``grid_pu``, ``grid_freq``
   * - DC link
     - two halves of 10 mF, 600 V each
     - ``c_half``, ``vp``, ``vn``
   * - PV source across the whole link
     - I = Isc (1 - exp((V - Voc) / Vk)), never negative, Isc 100 A,
       Voc 1,200 V, Vk 20 V
     - ``pv_isc``, ``pv_voc``, ``pv_vk``
   * - Resistive load across the whole link
     - none
     - ``r_load`` (ohm, 0 for none)
   * - Stiff source
     - each half held at its set value
     - ``dc_stiff``, ``vp_set``, ``vn_set``

You can change every variable in the table from a test case through the
instance ``u_plant``. Currents are positive out of the converter leg (L1) and
from the capacitor towards the grid (L2), which is the direction that
doc/cc.rst assumes.

Legs
~~~~

Each leg connects to the upper rail (+Vp), the neutral point (0) or the lower
rail (-Vn). P, O and N conduct to one rail whatever the current. In the
transitional states the diodes decide:

.. list-table::
   :header-rows: 1

   * - State (S1..S4)
     - Current out of the leg
     - Current into the leg
   * - 0100
     - neutral point (clamp diode)
     - upper rail (D1, D2)
   * - 0010
     - lower rail (D3, D4)
     - neutral point (S3, clamp diode)
   * - 0000
     - lower rail
     - upper rail

A leg in a transitional state whose current crosses zero during a step is
stopped at zero. A leg with zero current and no conducting path floats: its
voltage keeps its current at zero, which is the capacitor voltage plus the
common-mode voltage of the other legs, and it starts to conduct only when that
voltage leaves the rails. Because the filter star point is not tied to the
neutral point, only the differential part of the leg voltages drives current.
A forbidden gate combination is treated as 0000 (the monitor fails the run
first).

The DC halves integrate the PV current, the load current and the leg
currents drawn from their rails. The stiff source replaces both halves by their set values, which a test
can ramp.

Grid and sag generator
~~~~~~~~~~~~~~~~~~~~~~

The sag generator scales each phase of the source by its retained voltage
(``sag_retained``) and turns the source by ``sag_jump_deg`` from
``sag_start`` for ``sag_duration`` seconds (``sag_enable``). Equal retained
voltages give a balanced sag. A breaker (``breaker_closed``) can separate the
filter from the grid, so that the current channels read zero during the auto
offset. ``set_grid_angle`` restarts the source at a chosen angle with the
filter in its no-load steady state, which is only valid while the gates are
off.

Modulators
----------

Each channel is a second-order loop with delaying integrators:
y = sign(u2), u1 = u1 + x - y, u2 = u2 + u1 - y, bit 1 for y = +1. The loop is
stable for inputs within +-0.9 of full scale. An input beyond +-0.95 is
clipped there and counted in ``clipped``. The input is the plant value
scaled to the full scale of its channel, plus an optional sensor offset
(``offset[ch]`` in full-scale units).

.. list-table::
   :header-rows: 1

   * - Channels
     - Plant value
     - Full scale
   * - 0 to 2
     - capacitor voltages
     - 2.0 pu
   * - 3 to 5
     - grid-side currents
     - 3.0 pu
   * - 6 to 8
     - converter-side currents
     - 3.0 pu
   * - 9, 10
     - Vp, Vn
     - 2.0 pu
   * - 11
     - ``spare``
     - 1.0

The modulators are clocked by ``o_sd_clk`` after the forward isolator delay
(``delay_fwd``, 15 ns) and change their data at the rising edge. The return
isolators delay the clock by ``delay_ret`` (15 ns) and the data by a further
``delay_data`` (2 ns of clock-to-output time), so the chip sees a data change
just after each returned rising edge, as doc/sdm.rst expects. ``jitter`` adds
a uniform delay of up to that many nanoseconds to every forward edge.
``stop_clock`` holds the forward clock low, which stops the returned clock as
well. Every delayed edge runs in its own process, because a delay longer than
half a modulator period would otherwise drop edges.

Reference decimator
-------------------

``imb_tb_sinc3`` keeps the last 800 bits of every channel, captured at the
falling edge of the returned clock at the pins, and computes the sinc3 word of
any OSR from them. At every frame strobe the testbench looks for the number of
newest bits (0 to 8) that the chip window left out and requires the words of
all twelve channels to equal ``i_frame.raw`` exactly for one such number. The
search is needed because the synchronizer can see an isolator edge one clock
early or late. With 12 channels a wrong alignment cannot match by chance.

APB host
--------

The host drives its outputs 1 ns after a rising clock edge and takes
``o_pready``, ``o_prdata`` and ``o_pslverr`` at the falling edge before the
completing edge, so there is no sampling race with the chip. Each task checks
``o_pslverr`` against the expected value (no error unless asked) and fails
when ``o_pready`` has not come after ``TIMEOUT`` clocks (4,000 in the top,
enough for a transfer that waits through a 1,000-clock reset). Transfers are
back to back, with no idle clock between them. The testbench also fails when
``o_pready`` is high while the synchronized reset is asserted.

Gate monitor
------------

The monitor checks ``o_gate`` in every clock against doc/pwm.rst, with the
dead time and minimum pulse that the test programmed (the reset values, 160
and 240 clocks, unless a test changes them).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Class
     - Rule
   * - ``E_STATE``
     - Every leg is in 0000, 0100, 0010, 0110, 1100 or 0011.
   * - ``E_ORDER``
     - An outer switch rises only while its inner switch was on in the clock
       before. An inner switch falls only after its outer switch has been low
       for the dead time.
   * - ``E_DEAD``
     - A switch rises only after its complement (S1 with S3, S2 with S4) has
       been low for the dead time.
   * - ``E_LEVEL``
     - P and N are connected only through O, or through 0000.
   * - ``E_PULSE``
     - An outer pulse that ends in O lasts at least the minimum pulse less the
       dead time, or less twice the dead time plus one when the leg passed O
       for one clock on its way from the other level. The off time between
       two pulses of one outer switch is at least the minimum pulse. One clock
       of slack is allowed. Pulses cut by a reset or by 0000, and the first
       pulse after 0000, are not checked.
   * - ``E_RESET``
     - With the pin reset seen in clock r, the outer gates are low from clock
       r + 3 and every gate from r + 259. No gate rises from r + 3 until 258
       clocks after the pin is released, and every gate is low in that clock.

``strict`` (the default) fails the run on the first violation. With it
cleared the monitor counts violations per class in ``errors``, which the
self-test uses.

Tick log
--------

The logger writes one text file per reset, ``tick<N>.log`` in the run folder,
opened just before the reset so that every file starts with the first tick
after a reset. The lines of a tick are held back until the next frame strobe,
and a tick that a reset or the end of the run cuts off before all three
register records is left out, so every file holds whole ticks. One record per
line, numbers in hex without prefix unless noted:

.. list-table::
   :header-rows: 1
   :widths: 38 22 40

   * - Record
     - When
     - Source
   * - ``T <tick dec> <run> <outer_phase>``
     - at F
     - ``u_seq.o_tick``, ``u_ctrl.i_run``, ``u_ctrl.i_outer_phase``
   * - ``F <raw0> .. <raw11> <norm>``
     - at F
     - ``u_ctrl.i_frame``, raw words sign-extended to 32 bits, 8 digits each
   * - ``P <t_half>``
     - at F
     - ``u_ctrl.i_t_half``, 4 digits
   * - ``B <unit> <w0> .. <wN-1>``
     - at F
     - active banks ``u_ctrl.i_sync_coef``, ``i_cc_coef``, ``i_mod_coef``
   * - ``R <unit> <r0> .. <r63> <flags>``
     - clock of the unit's done
     - ``u_ctrl.u_<unit>.u_eng.o_reg`` and ``.o_flags``, done from
       ``u_ctrl.o_<unit>_done``
   * - ``S <cmp0> <cmp1> <cmp2> <upper> <cmp_sat>``
     - clock of ``u_ctrl.o_shadow_req``
     - ``u_ctrl.o_shadow``, ``u_ctrl.o_cmp_sat``
   * - ``L <latency dec>``
     - clock of ``u_seq.o_shadow_wr``
     - clocks from F to the shadow load
   * - ``Y <flags>``
     - clock of ``u_ctrl.o_sync_done``
     - ``u_ctrl.o_sync_flags`` (locked, phase jump, loss of sync, frequency
       clamp), 1 digit

The logger fails the run when a latency exceeds 480 clocks, whether or not a
log is open. ``+verbose`` also prints the done clock of every unit, counted
from F.

Tests
-----

Every top-level test builds the same file list and selects its case with
``+case``. The runner starts every run from random register contents
(``+verilator+rand+reset+2``). Tests that compare with the model have a
``test.py`` that passes every ``tick*.log`` of the build folder to the model's
comparison (``imb_model.compare``), which fails on the first differing bit.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Test
     - Stimulus and checks
     - Design-review row
   * - ``top_startup``
     - PSLVERR on an unmapped and an unbuilt region, a write to the read-only
       ID ignored. Sensor offsets on the six current channels with the
       breaker open, an auto-offset run per channel (offset word within 0.001
       of full scale of the plant offset), breaker closed, PLL lock, gate
       enable, grid current within 0.05 pu of zero once the integrators have
       settled. Compared with the model.
     -
   * - ``top_profile``
     - PLL lock and settled integrators, then 400 ticks of current steps (id
       and iq up to 0.4 pu), a 0.8 pu balanced sag of 4 ms and a 4 ms sag of
       phase a to 0.6 pu with a 20 degree phase jump, on a stiff link. Every tick from reset is compared with the model, and the latency
       of every tick is at most 480 clocks.
     - 6 (first tick after reset compared)
   * - ``top_overshoot``
     - SCR 6, PLL lock, integrators settled, then a 0.5 pu step of the
       d-axis reference, followed for 200 ticks. Prints the overshoot of the
       grid current above the reference as a fraction of the step, which
       must stay within 5 %, and the overshoot above the final value.
       Compared with the model.
     -
   * - ``top_reset``
     - Resets of 1, 3, 254 and 1,000 clocks, each in a leg in P, O, N, 0100
       and 0010, with the gate monitor, an APB read in the first clock after
       each reset and a restart. Then a reset in the middle of back-to-back
       APB traffic. Every tick after every reset is compared with the model.
       Two runs with different random initial states.
     - 1, 6
   * - ``top_osr``
     - OSR 128 to 32, 256, 32 and 128 while running. In the four frames after
       each change the normalised Vp of the frame and |V+| of imb_sync stay
       within 1 % of the value before. Compared with the model.
     - 4
   * - ``top_overmod``
     - PLL lock and settled integrators, then halves at 520 V and 440 V on
       their capacitors, a reactive reference of -1.0 pu (which raises the
       converter voltage beyond the linear range) and a PV source sagging
       from 960 V to 900 V. No compare saturation, integrators within
       ``int_max``, and the neutral-point difference falls. Compared with the
       model.
     - 3
   * - ``top_dclink``
     - Stiff link falling from 600 V to 450 V per half over 300 ticks while
       running, compared with the model.
     - 9
   * - ``top_watchdog``
     - The modulator clock stops while running. The sequencer watchdog trips,
       the missing clock is flagged, the outer gates are low within 16 clocks
       of the fault and every gate within 16 clocks plus the dead time. The
       clock returns, a clear restarts the chip. Compared with the model.
     -
   * - ``top_commit_trip``
     - A new ``kp`` and ``id_ref`` are committed in every round, and the
       stage trips near the apex that applies them: a host trip 1,500 and
       1 clocks before, in and 1 and 1,500 clocks after a valley and a peak
       apex, one ``GLB_CTRL`` write that carries both the commit and the host
       trip with its access in the clock before the apex and in the apex
       clock (which defers the commit to the next apex), and an overrun from
       a latency limit of 100 in the tick that the apex opens. In every
       round the active bank changes in the clock after the apex,
       ``PENDING`` is clear and the active copy reads back the new words,
       the outer gates are low within 16 clocks of the fault and every gate
       within 16 clocks plus the dead time, no gate rises after that, and a
       clear restarts the stage on the new bank. The overrun fault comes in
       clock F+101 and drops exactly one shadow load. ``test.py`` checks that
       the cc bank of the tick log changes only in the ticks that the run
       lists in ``commits.txt``, and compares every tick with the model.
     -
   * - ``top_windup``
     - PLL lock and settled integrators on a stiff link of 2 x 600 V. The
       link is lowered to 2 x 540 V and a reactive reference of -0.8 pu is
       held at the vector limit for 100 ticks. The limit is released by
       raising the link to 2 x 600 V, taken again at 2 x 540 V for 100 ticks
       and released by a zero reference. On every tick under
       the applied limit an integrator whose error has the sign of its
       previous output must not move, and no integrator may move towards
       the limit. After each release the grid current must pass the step
       from its value at the release to the reference by at most 5 %, come
       within 20 % of the step in 40 ticks (a linear step at SCR 6 takes 27
       ticks to 90 %) and leave the limit within 120 ticks. Compared with
       the model. The recovery bounds are not met at present.
     - 3
   * - ``tb_selftest``
     - The models alone, below.
     -

Model self-test
~~~~~~~~~~~~~~~

``tb_selftest`` checks the models against expectations that do not involve
the chip:

* modulators: DC inputs of 0, +-0.5 and +-0.85 within 4/R^2 of full scale at
  R = 32, 64 and 256, with and without jitter, and a 50 Hz sine within 2e-4
  of the float sinc3 average of the same input at R = 256; a stopped clock
  stops the return clock;
* plant: a reference NPC modulator with dead time drives the plant at SCR 6
  on a stiff link, and the fundamental of the grid current over one cycle
  matches the phasor solution of the LCL and grid within 3 % and 2 degrees,
  the dead-time voltage included; the PV source charges an idle link as the
  I-V curve predicts (within 0.05 V); with the gates off and the link below
  the line peak the diodes charge it to between 0.97 and 1.15 times the line
  peak with equal halves; above the line peak no current flows;
* gate monitor: a legal stream gives no error, and each of eight hand-made
  faults is caught in its class;
* APB host: writes, byte strobes, reads, wait states, PSLVERR and an access
  right after a reset against a small slave.

Running
-------

Run one test with ``make test-top_profile`` and all of them with
``make test``. The run folders are ``build/<test>/run<N>``, with ``sim.log``
and the tick logs. Plusargs of ``imb_tb_top``:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+case=NAME``
     - startup, profile, overshoot, reset, osr, overmod, dclink, watchdog,
       commit_trip or windup
   * - ``+seed=N``
     - seed of ``$urandom``
   * - ``+ticks=N``
     - length of the main phase of the case
   * - ``+verbose``
     - done clocks of every tick
   * - ``+lock_step=N``
     - frames between PLL status prints while waiting for lock
   * - ``+settle_gain=N``, ``+settle_ticks=N``
     - integral gain factor and ticks of the settling phase of the
       overshoot and overmod cases (16 and 250)

Run lengths and speed
---------------------

The chip with the plant and the modulators simulates about 170,000 clocks per
second in one run alone and 100,000 to 145,000 clocks per second per run when
eight runs share the eight cores of the CI machine. The PLL needs about 800
ticks after reset to report lock with the reset bank, so the cases that need
a locked PLL spend most of their time there. The run lengths below keep the
longest test near one minute, which leaves ``make test`` within ten minutes
with the builds.

.. list-table:: Results of the last full set of runs (eight in parallel)
   :header-rows: 1

   * - Test
     - Ticks
     - Simulated clocks
     - Wall time
     - Figures
   * - ``top_startup``
     - 1,230
     - 6.16 M
     - 45 s
     - offsets within 1.2e-5 of full scale, lock after 800 ticks, -0.47 pu
       of d-axis current 40 ticks after gate enable, within 0.03 pu of zero
       once settled
   * - ``top_profile``
     - 1,453
     - 7.27 M
     - 52 s
     - latency 261 clocks on every tick
   * - ``top_overshoot``
     - 1,293
     - 6.47 M
     - 45 s
     - overshoot -0.52 % above the reference (0.60 % above the final
       value), 90 % of the step after 2.6 ms
   * - ``top_reset``
     - 72
     - 0.40 M
     - 7 s
     - 20 resets in five leg states, no gate rule broken
   * - ``top_osr``
     - 354
     - 1.78 M
     - 16 s
     - no step above 1 % at any OSR change
   * - ``top_overmod``
     - 1,354
     - 6.77 M
     - 46 s
     - limit active from tick 50 on, no compare saturation, integrators
       within 0.49 pu, Vp - Vn from 80 V to -31 V
   * - ``top_dclink``
     - 302
     - 1.52 M
     - 15 s
     -
   * - ``top_watchdog``
     - 12
     - 0.07 M
     - 1.6 s
     - trip 6,215 clocks after the stop, outer gates low in the clock of the
       fault and all gates 2 clocks later

The model comparison matched every logged tick of these runs, including the
logs that start at a reset. The runs start from random register contents.
Assertions are switched off with ``$assertoff`` until the reset pin has been
low for four clocks, because every flop holds a random value until the
synchronized reset arrives two clocks after the pin. The gate monitor ignores
the gates until the first reset has reached them, and the logger drops the
records of a tick that began before its log was opened.

Not covered yet
---------------

* The trip input, the desaturation inputs, carrier sync and the supervisor
  are not exercised, because imb_prot and imb_outer are not built. Design
  review rows 5, 7 and 8 wait for them. Rows 2 and 11 are covered by the unit
  tests of imb_pwm and imb_eng, and row 10 by the ``make test`` wall time.
* The PV source is used only where the neutral-point drift matters, because
  no loop holds the link voltage until imb_outer exists.
* The O gap between a P and an N pulse of one leg is not checked, and the
  minimum-pulse bounds carry one clock of slack.
* The sag matrix, the three random runs of 1,500 ticks and the trip bound
  from a fault source are not part of this testbench yet.
