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
   * - ``imb_tb_cases_prot.svh``
     - Protection, trip-bus and recorder cases, included in ``imb_tb_top``.
   * - ``imb_tb_cases_apb.svh``
     - APB port case and its pin monitor, included in ``imb_tb_top``.
   * - ``imb_tb_cases_rec.svh``
     - Recorder data read case at the pins, on the monitor of the APB case
       and the apex log of the recorder cases, included in ``imb_tb_top``.
   * - ``imb_tb_cases_meas.svh``
     - Calibration, PLL clamp, window-comparator and supervisor-trigger
       cases with their checkers, included in ``imb_tb_top``.
   * - ``imb_tb_cases_gate.svh``
     - Dead-time, minimum-pulse and carrier-sync cases, with a
       clock-by-clock reference of the gate stage at the pins and a
       testbench sync master, included in ``imb_tb_top``.
   * - ``imb_tb_dual``
     - Two chips with their own models on one trip bus. The sync case also
       connects ``o_sync`` of stage 0 to ``i_sync`` of stage 1. File list
       ``imb_tb_dual.f``.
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

After reset ``OUTER_MODE.HOST_REF`` is 0, so imb_cc follows the references of
imb_outer. The cases that step the references of the cc bank set
``HOST_REF`` before the gates are enabled, and again before the first
reference write after any later reset. The outer-loop cases below leave it
clear.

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
off. ``start_sag(retained, jump_deg, duration)`` starts a sag at the present
plant time.

The plant also keeps the peak of the grid-side and converter-side phase
currents (``i2_peak``, ``i1_peak``, in amperes) and the range of the whole
link (``vdc_min``, ``vdc_max``, in volts). ``reset_meters`` restarts them.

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
well. The delayed edges are kept as timed events and applied at the falling
clock edge before their time. The chip samples its pins at rising edges only,
so it sees each edge in the same clock as with a true delay, and the plant
changes its outputs at rising edges only, so each modulator reads the same
input. The return data delay (``delay_ret`` plus ``delay_data``) must be
longer than one clock (12.5 ns), because the new bits are read at the falling
edge after the modulator edge.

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

Between transfers the host normally keeps its request lines as they were.
Set ``idle_mode`` to ``IDLE_RANDOM`` to drive random values on ``PADDR``,
``PWRITE``, ``PWDATA``, ``PSTRB`` and ``PPROT`` from the clock after each
transfer, or to ``IDLE_UNKNOWN`` to drive them unknown. In both modes a read
also carries random ``PWDATA`` and ``PPROT``. Verilator has two states, so
an unknown value reaches the chip as one fixed value that
``--x-assign unique`` picks at start-up.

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
       two pulses of one outer switch is at least the minimum pulse. The O
       state between a P and an N pulse of one leg lasts exactly one clock
       (the request went straight from one level to the other) or at least
       the minimum pulse less the dead time. No slack is allowed. Pulses cut
       by a reset or by 0000, and the first pulse after 0000, are not
       checked.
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
after a reset. The lines of a tick are held back until the next frame strobe.
A tick that a reset or the end of the run cuts off before the register
records of imb_sync, imb_cc and imb_mod is left out, so every file holds
whole ticks. Only the last tick of a file may lack the imb_outer register
record and the ``E`` record. One record per line, numbers in hex without
prefix unless noted:

.. list-table::
   :header-rows: 1
   :widths: 38 22 40

   * - Record
     - When
     - Source
   * - ``T <tick dec> <run> <outer_phase> <tripped>``
     - at F
     - ``u_seq.o_tick``, ``u_ctrl.i_run``, ``u_ctrl.i_outer_phase``,
       ``u_ctrl.i_tripped``
   * - ``F <raw0> .. <raw11> <norm>``
     - at F
     - ``u_ctrl.i_frame``, raw words sign-extended to 32 bits, 8 digits each
   * - ``P <t_half>``
     - at F
     - ``u_ctrl.i_t_half``, 4 digits
   * - ``B <unit> <w0> .. <wN-1>``
     - at F
     - active banks ``u_ctrl.i_sync_coef``, ``i_cc_coef``, ``i_mod_coef``,
       ``i_outer_coef``
   * - ``C <w0> .. <w11>``
     - at F
     - ``u_ctrl.i_outer_cfg``
   * - ``A <mode>``
     - at F
     - word 0 of ``u_ctrl.i_outer_cfg`` (``OUTER_MODE``) as it was at the
       last apex, the reference source of imb_cc in the tick
   * - ``X <id_p> <iq_p> <id_n> <iq_n> <valid>``
     - at F
     - ``u_ctrl.o_outer_exp``, the references that imb_cc reads in the tick
   * - ``K <clock dec> <tripped>``
     - every clock from F in which ``u_ctrl.i_tripped`` changes
     - the clock counted from F and the new value
   * - ``R <unit> <r0> .. <rN-1> <flags>``
     - clock of the unit's done
     - ``u_ctrl.u_<unit>.u_eng.o_reg`` and ``.o_flags``, done from
       ``u_ctrl.o_<unit>_done``. N is the register count of the unit
       (``SYNC_N_REGS``, ``CC_N_REGS``, ``MOD_N_REGS``, ``OUTER_N_REGS``)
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
   * - ``E <state> <ticks> <trips> <changes>``, all decimal
     - at the next F
     - ``u_ctrl.o_outer_stat`` at the end of the tick, and the number of
       clocks from F to the next F with ``o_sup_trip_evt`` and with
       ``o_sup_change_evt`` high

The logger fails the run when a latency exceeds its ``LATENCY_MAX`` (480
clocks unless the test sets it), whether or not a log is open.
``+verbose`` also prints the done clock of every unit, counted
from F.

Control datapath harness
------------------------

``dv/tests/ctrl_random`` runs the control datapath without the rest of the
chip: imb_ctrl as ``u_ctrl`` (so the observation points of doc/interface.rst
apply), imb_seq, and the shared tick logger. The banks and the outer
configuration are driven directly, and a small stand-in takes the place of
imb_prot. An apex comes every 680 clocks (plus or minus 4) and the frame
strobe 208 clocks after it, the shortest time from an apex to its frame in
the chip (6 R + 16 clocks at OSR 32), which imb_cc needs for the cut that
it runs from the apex. A run of 1,500
ticks takes 1.02 million clocks instead of 7.5 million. The
tick leaves room for a shadow load at the latency limit of 456 clocks and
the done of imb_mod after it, because an apex between F and the shadow
load is an overrun. The apex drives ``i_apex`` of imb_ctrl and imb_seq,
and imb_seq supplies the tick count and the outer phase, as in the chip, so
every fourth tick is an outer tick. ``test.py`` replays ``tick.log`` of each
run through the integer model (doc/model.rst).

Stimulus
~~~~~~~~

The frames come from a grid that moves in plausible ways: frequency drift and
steps between 45 and 55 Hz, phase jumps of up to a quarter turn, currents up
to 1.2 pu with up to 0.2 pu of negative sequence, unbalanced and sagging
half-links that drive imb_mod into its vector limit, channel offsets, OSR
changes between 32 and 256, and now and then fully random raw words. T_HALF
changes only the compare scaling, and the grid keeps the 62.5 us step,
because the PLL bank is scaled for it.

Sags start at 0.4 % of the ticks plus 0.1 % times the activity, so the quiet
run has them too. A sag keeps 0.02 to 0.85 pu of positive sequence and up to
0.4 pu of negative sequence, moves within itself, and lasts 100 or 200 ticks
on average, because ``|V+|`` of imb_sync follows the grid with a time constant
of about 100 ticks. After a sag the grid returns to 0.96 to 1.1 pu or to just
above the SAG exit threshold, and a third of the sags come back for a second
dip 40 to 150 ticks later.

Between the random sags the harness runs ride-through episodes, one at a
time and in turn, each aimed at supervisor transitions that random sags
reach only rarely. An episode enables the supervisor, sets the thresholds
and a ramp of 30 to 45 outer ticks, and then watches ``o_outer_stat``. It
acts in the way a host would, by moving the grid or rewriting the
configuration when the state it waits for has come, and it ends at its
target state or after 700 ticks.

.. list-table::
   :header-rows: 1

   * - Episode
     - Sequence
     - Target
   * - Ride-through
     - Sag, the grid returns once the state is SAG
     - RECOVERY to NORMAL
   * - Second dip
     - As above, a new sag once the state is RECOVERY
     - RECOVERY to SAG
   * - Envelope out in SAG
     - Sag below a breakpoint of 0.8 pu allowed for 3 to 10 outer ticks
     - SAG to TRIP
   * - Envelope out in RECOVERY
     - As the ride-through, and a breakpoint of 1.5 pu allowed for 1 to 4
       outer ticks is written once the state is RECOVERY
     - RECOVERY to TRIP
   * - Envelope out in NORMAL
     - The same breakpoint written in NORMAL, no sag
     - NORMAL to TRIP

The gates toggle at random outside episodes, with short spells off, and
stay on during an episode. Bank words move by 5 % around their reset values,
and now and then by 50 % or to a random value, except the PLL gains, limits
and tick constants, which only take the small changes so that the PLL can
lock. The harness keeps ``k_lpf_keep`` at 1.0 minus ``k_lpf`` and the limit
words non-negative, as doc/regs_cc.rst requires, and sets ``lock_ticks`` to
40 and ``los_ticks`` to 200 so that a run can reach both flags. The outer bank
is drawn inside the ranges of doc/regs_outer.rst (``IMAX`` from 0 to 1.9 pu,
slopes and ``K_NEG`` over their signed range), and the outer configuration
sets ``HOST_REF`` in a quarter of the draws, ``DROOP`` in half and clears
``SUP_EN`` in a tenth, with a strict or a lenient envelope and now and then a
breakpoint above the SAG exit. Banks, configuration and T_HALF change only in
the apex clock, as at a commit.

The grid impedance of the cut (``r_g`` and ``x_g``, cc words 30 and 31) is
drawn at the start of a run and at about one apex in a hundred, from a seed
of its own so that the other draws of a run stay as they were. A draw is
zero in a fifth of the cases, the grid's at an SCR between 3 and 12 with
X/R 10 in 45 %, twice that in a fifth, and a wild pair in the rest: both
parts negative, a reactance of 2 to 7.9 pu, a resistance alone, a pair
over the whole Q3.14 range, or a negative Z_g that nearly cancels Z_f.
Pairs that put ``|Z|`` outside its legal range of 1/16 to 5.6 pu drive the
cut into saturation, where only the agreement with the model is checked.
The harness keeps the resistance and the reactance of Z_f + Z_g inside
[-8, 8), as doc/cc.rst requires, here and after the random bank changes,
which move words 30 and 31 with the others. A wild pair can hold the cut,
and a held cut holds the ramp of RECOVERY, so a sensible pair replaces it
20 to 40 ticks later, and none is drawn during an episode. Every draw
after the first is committed alone: it waits for an apex at which no other
word of any bank or of the outer configuration changes.

Infeasible stretches come every 300 ticks from tick 100. For 40 ticks the
grid rises to 1.08 to 1.15 pu over halves of 0.55 to 0.95 pu, the gates
stay on, and a capacitive reference of 0.6 to 1.2 pu (with up to 0.5 pu
of d current) is held against the other draws. The stretches take the
host references (``HOST_REF`` set) and the outer references (``HOST_REF``
and ``DROOP`` clear, ``Q_REF`` at the capacitive value and ``IMAX`` 1.0
to 1.5 pu) in turn. Twenty ticks into each stretch Z_g is committed alone
while the cut acts. A stretch that falls due during an episode waits for
its end, and no episode starts during a stretch.

``REF_STEP`` (outer word 17) is drawn once per run between 0.02 and
0.2 pu and kept through every change of the outer bank. At about one apex
in 30 outside the stretches, Iq+, ``|I-|`` or ``IMAX`` steps by 0.3 to
0.8 or by 1.5 to 4 times ``REF_STEP``, and the next such step takes it
back. Iq+ moves through ``Q_REF``, or through ``V_REF`` divided by
``K_DROOP`` under droop. ``|I-|`` moves through ``K_NEG`` divided by the
negative sequence of the grid, and only in SAG and RECOVERY with more
than 0.05 pu of it, since the negative-sequence reference is zero in
NORMAL. Otherwise ``IMAX`` steps.

The imb_prot stand-in sets ``i_tripped`` at the apex after
``o_sup_trip_evt``, and at random apexes outside episodes, and a clear
follows 8 to 60 ticks later at an apex. ``i_run`` is low while tripped. Note
that imb_prot itself raises ``o_tripped`` in the clock after the event. The
stand-in waits for the apex, so the harness never changes ``i_tripped``
between F and the supervisor evaluation. The ``K`` records cover such a
change at the top level.

Checks
~~~~~~

The latency limit of the harness is 456 clocks, the 5 % margin that the
specification keeps under the 480 clocks of the requirements. The
simulation fails on a cycle watchdog, a unit that does not finish within
480 clocks of F, a tick without exactly one done of each engine that runs
every tick and one shadow request, an overrun or watchdog event of imb_seq, a
compare set that imb_seq passes on changed, or a latency above 456 clocks.
It also fails when a run has no commit of Z_g alone, no stretch of either
reference source, or no step above or below ``REF_STEP``.
At the end it prints the outer runs per phase, the episodes completed, the
count of every supervisor transition, the commits of Z_g alone, the
stretches and the reference steps. ``test.py`` then fails on:

* any tick that differs from the integer model, a log that is not 1,500
  ticks long, or a latency above 456 clocks,
* a supervisor transition of doc/outer.rst that none of the three runs
  reaches, or a transition that the page does not allow,
* a condition below that no matched tick reaches,
* a difference above 2e-4 between imb_cc of the integer model and its
  real-number equations (doc/model.rst),
* a cut of imb_cc that differs from the rule of doc/cc.rst (Feasible
  reference) in real numbers by more than 1e-3 pu plus one step of the
  admittance quotient, or a ``cut_ilim`` flag that the rule does not give,
* a run that takes more than 240 s of CPU time for simulation and replay
  together.

The rule of the cut is formed for each tick from what the tick used: the
references, v+dq and ``|v-dq|`` of imb_sync and the filtered
positive-sequence current of the tick before, VLIM and the damping share of
imb_mod of the tick before, and the link hold, the two filters and the
reference in use that imb_cc left in its registers, so rounding does not
pile up from tick to tick. The admittance quotient q of the unit,
``floor(2^-8 / |Z|^2 65536)``, has a coarse step where Z is large (q is 587
at twice the grid of SCR 3 and 8 at 5.6 pu), so the rule uses it and allows
one step of it, ``(1 - s) |Z| |v_s| / 256``. Ticks in which a vector
reaches 15 pu, ticks with ``|Z|`` outside its legal range of 1/16 to 5.6 pu,
where the cut saturates, and ticks whose lag residual lies within 1e-3 pu
of its threshold are counted and left out, and the flag is compared only
where every limit is more than 2e-3 pu from its decision.

The conditions are a change of the outer configuration and of the outer
bank in each of the four outer phases, outer ticks, ``|V+|`` below 0.9 pu,
``|V-|`` above 0.05 pu, an unbalanced grid while imb_mod limits the vector,
the vector limit itself, a tick right after the limit released in which an
error of imb_cc opposes its output of the tick before, ticks with the host
and with the outer references, every outcome of the vector limit of
imb_mod (doc/mod.rst), a cut with Z_g zero and with Z_g non-zero, a commit
of Z_g alone and one while the cut acts, a cut of the host and of the outer
references with ``|V+|`` above 1.05 pu, and a change of Iq+, ``|I-|`` and
``IMAX`` above and below ``REF_STEP``. A change of Iq+ or ``|I-|`` is taken
from the references that reach imb_cc at the apex after an outer tick, and
a change of ``IMAX`` from the banks of two outer ticks, each against
``REF_STEP`` of the outer tick that made it. To reach the limit outcomes,
the harness lowers both
half-links for 24 of every 250 frames to 0.45, 0.75 or 0.95 pu in turn,
without a random draw. ``test.py`` also prints the one-tick
error bound of every register and the outer references against the
real-number model (doc/model.rst). Those figures are reported here and
checked elsewhere (``model_outer``).

.. list-table::
   :header-rows: 1

   * - Run
     - Seed
     - Disturbance rate
   * - 1
     - 1
     - 30 %
   * - 2
     - 2
     - 100 %
   * - 3
     - 3
     - 300 %

Results
~~~~~~~

The figures below come from ``make test-ctrl_random COV=1`` with two jobs,
on the tree with the cut of imb_cc from the apex, the limit of imb_mod
towards the anchor and the clamp skip of imb_outer, on a machine shared
with other builds.

.. list-table:: Results of ``ctrl_random`` built for coverage
   :header-rows: 1

   * - Run
     - Ticks matching the model
     - Worst latency
     - CPU time, simulation
     - CPU time, replay
   * - 1
     - 1,500 of 1,500
     - 398 clocks
     - 4.9 s
     - 6.7 s
   * - 2
     - 1,500 of 1,500
     - 398 clocks
     - 4.2 s
     - 6.4 s
   * - 3
     - 1,500 of 1,500
     - 398 clocks
     - 3.7 s
     - 5.6 s

Each run simulates 1.02 million clocks. The replay runs the integer model
and its exact twin and checks imb_cc, its cut and the outer references
against their real-number equations. Every condition and every supervisor
transition is reached, and the seven ``c_ctrl_`` cover points count in
every run. The cut stays within 0.21 of its bound over 3,956 compared
ticks. 541 ticks are left out, with a vector beyond 15 pu, a Z outside its
legal range or a lag residual at its threshold. The voltage cut, the current
bound alone and ``cut_ilim`` are reached in 2,658, 8 and 740 ticks. A plain
``make test-ctrl_random`` of this tree gives the same ticks, latency and cut
figures.

.. list-table:: Supervisor transitions over the three runs
   :header-rows: 1

   * - From
     - To NORMAL
     - To SAG
     - To RECOVERY
     - To TRIP
   * - NORMAL
     -
     - 16
     - 0 (not allowed)
     - 4
   * - SAG
     - 3
     -
     - 13
     - 4
   * - RECOVERY
     - 4
     - 5
     -
     - 3
   * - TRIP
     - 10
     - 0 (not allowed)
     - 0 (not allowed)
     -

The largest differences from the real-number models were 1.59e-5 for imb_cc
(a decoupled current) and 3.03e-5 pu^2 for the square of id+ of imb_outer.

Tests
-----

Every top-level test builds the same file list and selects its case with
``+case``, except ``top_dual``, ``top_dual_sync`` and ``top_regmap``, which
have testbenches of their own. The runner starts every run from random
register contents (``+verilator+rand+reset+2``). Tests that compare with the model have a
``test.py`` that passes every ``tick*.log`` of the build folder to the model's
comparison (``imb_model.compare``), which fails on the first differing bit.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Test
     - Stimulus and checks
     - Design-review row
   * - ``top_startup``
     - PSLVERR on a write to the unmapped region at 0xC00 and a read of the
       first unmapped word of the outer bank (0x644), a write to the
       read-only ID ignored. Sensor offsets on the six current channels with the
       breaker open, an auto-offset run per channel (offset word within 0.001
       of full scale of the plant offset), breaker closed, PLL lock, gate
       enable, grid current within 0.05 pu of zero once the integrators have
       settled. Compared with the model.
     -
   * - ``top_profile``
     - PLL lock and settled integrators, then 400 ticks on a stiff link.
       At tick 10 ``VDC_REF`` is set to the link and Z_g to the plant's
       grid (SCR 6, X/R 10), committed alone. Current steps (id and iq up to
       0.4 pu), a 0.8 pu balanced sag of 4 ms and a 4 ms sag of phase a to
       0.6 pu with a 20 degree phase jump follow. From tick 330 the grid is
       at 1.08 pu over 2 x 520 V and iq is -0.6 pu, which the link cannot
       carry. Z_g is doubled alone at tick 345, the outer references take
       over at tick 355 with ``Q_REF`` 0 and ``VDC_REF`` at the link, and
       ``Q_REF`` steps to -0.6 pu at tick 365. The grid, the link and
       ``Q_REF`` return at tick 385. Every tick from reset is compared with
       the model, and ``test.py`` checks that the latency of every tick is
       at most 456 clocks.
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
   * - ``top_gate_time``
     - PLL lock and gate enable, then ``PWM_CFG0`` and ``PWM_CFG1`` written
       through the host in one half, away from its apexes, so that both are
       taken at the next apex: dead time 1 with minimum pulse 0, 37 with 20,
       255 with 1,200, 37 with 1,200 and a dead-time field of 0, for four to
       six halves each, and a minimum of 6,000 for two halves. A reference
       of the PWM and gate stage page judges every clock of ``o_gate``. It
       takes the valleys from ``o_sync``, the compare set of every shadow
       load (``u_ctrl.o_shadow`` at ``u_seq.o_shadow_wr``) and the words as
       written, forms the request of each phase with the minimum-pulse rule
       and the two-clock request delay, and steps the leg sequencer table
       with the dead time in force. The pins must match it in every clock,
       the gate monitor runs with the dead time and minimum pulse in force,
       and the shortest dead time at the pins must equal the programmed
       one. The minimum is then written against the compare set of the
       coming apex, one clock below, equal to and one clock above the
       shortest active part of a phase (long parts, then parts of at most
       400 clocks with a minimum of 0 in every fourth half) and the
       shortest O part. A minimum one clock above the shortest part, written
       in the clock before an apex, must drop that part at the apex, and
       one written in an apex clock must leave that half alone and be taken
       at the next apex. The dead time goes from 255 to 37 with the write in
       the clock before a valley at which a phase waits for its outer
       switch, which must rise two clocks after the valley, from 37 to 255
       with the write in an apex clock, which takes it at the next apex,
       and from 255 to 1 inside a half. The gates are then turned off and
       on with dead times of 255 and 1. The pins do not show the clock in
       which the gate enable reaches the unit, so the reference pauses there
       and the monitor alone judges the turn-off and the start from 0000,
       whose shortest dead time must equal the programmed one. The stage
       must keep running. Two runs with different random initial states,
       5.1 M clocks and about 15 CPU-seconds each, in which about 1.05 M
       clocks after the lock are judged with no mismatch
       (``make test-top_gate_time``). A request
       straight from one level to the other, which the sequencer takes
       through one clock of O, occurs once in each run.
     -
   * - ``top_gate_sync``
     - PLL lock and gate enable, ``SYNC_LIMIT`` 6, follower mode and a
       testbench master on ``i_sync``: on the follower valleys, then 45
       clocks late, 50 clocks early, with a uniform jitter of up to 9
       clocks, half a period away and back, then 37 clocks late with a
       ``SYNC_LIMIT`` of 0, which must not correct, and back with the limit
       of 6. A master valley exactly T_HALF after the follower valley must
       shorten the follower halves and one clock less must lengthen them.
       The master then stops and
       restarts with its first valley 5 clocks before a follower valley
       (seen in the clock of the lag computation) and 4 clocks before (not
       seen). With the master 100 clocks away the follower mode is cleared
       in the rising half of a correction, and the falling half must still
       take the rest of the correction, because the mode of the valley holds
       for the whole period. The stage then runs in master mode with
       master pulses 313 clocks away. At every valley the testbench computes
       the lag and
       both corrections of the PWM and gate stage page and requires
       ``o_sync`` at the predicted valley, the apex of every frame (6R + 16
       clocks before its strobe) at the predicted clock, every half within
       T_HALF plus or minus ``SYNC_LIMIT``, exactly one shadow load between
       two frames and before the apex, and ``PWM_STAT1.LENGTH`` and
       ``PWM_STAT0.SYNC_SEEN`` as predicted in the middle of a rising half.
       After each offset the follower valley must fall in the clock of the
       master valley. Master mode must not correct. No overrun, watchdog or
       trip. Two runs, 5.2 M clocks and about 15 CPU-seconds each
       (``make test-top_gate_sync``). The first runs of the test failed
       on the mode write, because the page then gave a correction of 0 for
       any half sampled in master mode, while the unit keeps the mode of the
       valley for the whole period (falling half of 5,006 clocks). The page
       now states what the unit does, and the check follows it.
     -
   * - ``top_dual_sync``
     - ``imb_tb_dual`` with ``o_sync`` of stage 0 on ``i_sync`` of stage 1.
       Stage 0 is moved 100 clocks behind by one half of T_HALF + 100, then
       stage 1 follows with the reset ``SYNC_LIMIT`` of 8. It must lock
       within ``|e| / 2M + 3`` periods, hold the clock of the master valley
       for four more valleys, change no half (measured from its frames) by
       more than 8 clocks and use the full 8. The ``o_sync`` pulses of both
       stages must fall on the valley apexes of their frames, and both
       stages must keep running. Two runs, 0.26 M clocks and about 2
       CPU-seconds each, locked after 8 periods against the bound of 9
       (``make test-top_dual_sync``).
     -
   * - ``top_apb``
     - The APB port at the pins, with the gates off. A monitor judges every
       clock against the APB timing of doc/interface.rst: the wait clocks of
       every kind of transfer, ``o_pready`` low in every clock of the
       synchronized reset (the pin two clocks late), ``o_prdata`` 0 outside
       the access phase, in the access clocks of a write, in every wait
       clock of a read outside the reset and with an error, and
       ``o_pslverr`` only in
       access clocks and for unmapped addresses. The response ports must
       not move inside a clock when the request lines change 1 ns after
       the edge. Apexes are taken from ``o_sync`` and the reset T_HALF. The
       case runs back-to-back traffic
       (a read right after a write of the same address, reads of different
       addresses in a row, random transfers with byte strobes and unaligned
       addresses), 24 unmapped addresses with a read-back of the registers
       that they would alias, writes to read-only registers and bits,
       recorder data reads in the clocks around a record write on a new and
       on a wrapped ring, writes to all four pending banks while a commit is
       pending up to its apex clock, reads of ``PENDING``, the active
       copy and ``REC_STATUS.NEXT`` in and after the apex clock, and a
       write of the norm word with its own value in an apex clock. Resets of
       1 to 44 clocks fall on the setup clock, the wait clock or other
       access clocks, or end just before or in the setup clock, of a
       register read and write, an unmapped read and write, a pending-bank
       write and the recorder data reads, one of them a read that met a
       record write on the wrapped ring. A transfer held over the reset must
       complete in the first clock after it, a recorder data read in the
       second. A write or ``REC_DATA_HI`` read
       that completes after the reset is expected to take effect. The
       traffic runs with each of the three idle modes of the host. Two runs
       with different random initial states, 2.76 M clocks and about 7.5
       CPU-seconds each (``make test-top_apb``).
     - 15, 18
   * - ``top_rec_read``
     - Recorder data reads at the pins, with the gates off and the monitor
       of ``top_apb``. ``REC_SELECT`` 0x1901_1900 records va, the PLL
       angle, vb and the angle again, so both data words change in every
       tick. A first recording of 30 ticks is stopped and read back, every
       record through ``REC_DATA_LO`` twice and then ``REC_DATA_HI``. Each
       word must equal the log of ``u_ctrl.o_obs`` at every apex that
       ``top_rec`` keeps, and each read must wait one clock. A second
       recording then writes over the first, and at 24 record writes reads
       are placed on the write: set up in the clock before it or in it, as
       the second of two reads back to back, after an index write, a status
       read or a ``REC_DATA_HI`` read, and of the next position. A data read
       set up in a record write clock must wait two clocks and return the
       record after the write, and one set up earlier must wait one clock
       and return the record before it. Three data reads held over a reset
       must complete in the second clock after it and read
       position 0. ``o_prdata`` must be 0 in every clock that completes no
       read, except an access clock in reset, where the register page leaves
       it undefined. Two runs with different random initial states, 0.30 M
       clocks and about 2 CPU-seconds each (``make test-top_rec_read``).
     -
   * - ``top_regmap``
     - Builds its own testbench, imb_top with the APB host and the
       modulators at zero input and no plant. After a reset of 400 clocks
       it reads ``PWM_STAT0`` inside the internal reset and then all 1,024
       word addresses. With the modulator clock stopped, so that no frame
       or auto-offset run starts, every mapped word gets all ones, all
       zeros, a walking one, a walking zero and all ones through each byte
       strobe, each write with a read before and after it (the commit bit
       of ``GLB_CTRL`` is left out). Every mapped word is read at its four
       byte addresses, and every unmapped address is written twice and read
       between two reads of the whole map. Every pending bank word then gets
       its own value, a commit is requested just after a valley, a bank
       write is tried while it is pending, and both copies are read after
       the apex. ``test.py`` builds the expected map from the register
       tables that the Interface page includes (address, access type,
       reset value, fields, the width of each bank word from its format)
       and fails on a table line that it cannot read. It checks every read
       against the map, PSLVERR and read data 0 on every unmapped address,
       no change of any word across the unmapped accesses, and the commit
       in both copies at the apex T_HALF after the valley. It also compares
       the reset words of Tuning, Reset values with the bank tables, and
       ``sw/imb_regs.h`` with the same tables (bases, addresses, field
       positions and widths, masks and reset values), naming the side that
       looks wrong and, for a reset value or mask, what the chip shows. On
       this tree the chip and the header match every table.
     - 15
   * - ``top_osr``
     - OSR 128 to 32, 256, 32 and 128 while running. In the four frames after
       each change the normalised Vp of the frame and ``|V+|`` of imb_sync stay
       within 1 % of the value before. Compared with the model. A second run
       (``osr_short``) sets T_HALF 640 at OSR 32 and one window at OSR 42, whose
       shadow load would fall after the next apex. That tick must be a late
       overrun, and the stage must trip with ``FLT_OVERRUN`` and every gate
       low.
     - 4
   * - ``top_osr_t512``
     - From reset, ``NORM`` 0x5A00_0020 (OSR 32), two apexes, then
       ``PWM_CFG0`` 0x08A0_0200 (T_HALF 512), with the gates off. From the
       first half of 512 clocks the run follows 40 ticks (ten outer ticks,
       so every outer phase comes more than once). Each tick must have one
       frame, apexes 512 clocks apart and exactly one late overrun, because
       the Sequencer page (Half period and OSR) makes every tick at T_HALF
       512 a late overrun. At the end the sequencer must show the late cause
       alone, ``GLB_STAT`` ``TRIPPED`` with ``FIRST_FAULT`` 10,
       ``PROT_LATCHED`` 0x0400 alone, ``o_trip`` high, every gate low and no
       error event in ``GLB_STATUS``. Any assertion fails the run. One run,
       31,000 clocks and under a CPU-second.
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
       raising the link to 2 x 680 V, taken again at 2 x 540 V for 100 ticks
       and released by a zero reference. At SCR 6 the -0.8 pu reference
       lifts the filter voltage to 1.16 pu and needs 1.24 pu of converter
       voltage, against a limit of 1.11 pu at 2 x 540 V, 1.23 pu at
       2 x 600 V and 1.39 pu at 2 x 680 V. A zero reference needs 1.00 pu.
       On every tick each of the four integrators must follow the rules of
       doc/cc.rst within 2e-5 pu: the preset ``(1 - k_ff) v`` with the gates
       off, and with them on the move by the old minus the new ``k_ff``
       times v, then
       ``clamp(x + ki e + k_track dv, int_max)`` with the difference of its
       own axis (none in the negative frame), a hold of the negative frame
       after the radial backstop and a hold of an axis whose error has the
       sign of its previous output after the compare backstop. This rule is
       checked in the windup cases only. After each release the
       grid current must pass the step from its value at the release to the
       reference by at most 5 %, come within 20 % of the step in 40 ticks (a
       linear step at SCR 6 takes 27 ticks to 90 %) and leave the limit
       within 120 ticks. From 40 ms after each step to the next one the
       peak grid current stays within 1.1 ``IMAX`` (Windup under the cut,
       below). Compared with the model.
     - 3, 17
   * - ``top_sag``
     - Balanced-sag matrix under the outer loop, one run per required case,
       below.
     -
   * - ``top_sag_reported``
     - The reported cases of the matrix, one run per case, under ``make
       report``.
     -
   * - ``top_outer_windup``
     - Outer loop at SCR 6. ``IMAX`` is lowered to 0.3 pu for 400 ticks, so
       the PV source lifts the link while the DC loop asks for more current.
       The fundamental of the peak phase current stays within 1.05 ``IMAX``
       and the link must rise at least 2 % above its reference. After
       ``IMAX`` returns to 1.0 pu the link must not fall below 98 % of its
       reference and must stay within 2 % of it from 990 ticks on
       (doc/outer.rst, Tuning). Compared with
       the model.
     -
   * - ``top_outer_overmod``
     - Outer loop at SCR 6 with the halves started at 560 V and 480 V.
       ``Q_REF`` of -1.0 pu takes the whole of ``IMAX``, so no active
       current is left, while a 10 ohm load and a PV open-circuit voltage
       falling from 1,200 V to 1,000 V over 300 ticks work to pull the link
       down. The vector limit must act, with no compare
       saturation, integrators within ``int_max`` and a falling
       neutral-point difference. With ``Q_REF`` back at 0 the link must come
       at least 10 V closer to its reference (or within 1 % of it) in 400
       ticks. No trip. Compared with the model.
     - 3
   * - ``top_outer_precharge``
     - Gates off for 1,600 ticks under the outer loop while the PV source
       charges the link from 600 V to about 1,200 V, 70 V above its
       reference. The cc integrators must read 0 at every check and within
       0.01 pu on the first enabled tick, and the first DC-link reference
       must not exceed ``(KP_DC + KI_TS_DC)`` times the link error (plus 10 %
       and 0.02 pu). No trip and a grid-current peak below 1.2 pu in the 40
       ticks after the start. Compared with the model.
     - 14
   * - ``top_sup_trip``
     - Outer loop at SCR 6 with envelope breakpoint 0 set to 10 ms below
       0.5 pu, and a balanced sag to 0.2 pu for 60 ms. The supervisor trip
       event must come, the outer gates must be low 16 clocks and every gate
       16 clocks plus the dead time after it, ``GLB_STAT`` must show
       ``TRIPPED``, ``FIRST_FAULT`` 13 (supervisor) and ``SUP_STATE`` TRIP,
       and the supervisor must stay in TRIP after the sag has ended. A clear
       must be accepted, the supervisor must be back in NORMAL, the gates
       must run, and in the next 400 ticks the link must come at least
       10 V closer to its reference (or within 1 % of it) without a new
       trip. The reset DC gains need about half a second to bring the link
       down from the PV open-circuit voltage. Compared with the model.
     - 8
   * - ``top_nseq_limit``
     - Outer loop at SCR 6 with ``K_NEG`` 2.5 and a sag of phase a to 0.1 pu
       with a 25 degree jump for 120 ms. The supervisor must enter SAG, the
       negative-sequence current must exceed 0.2 pu, and the fundamental of
       the peak phase current, measured over two cycles from 40 ms into the
       sag, must stay within 1.05 ``IMAX``. No trip and no loss of sync.
       Compared with the model.
     - 7
   * - ``top_nseq_step``
     - Host references at SCR 6 on a stiff link, id+ at 0.3 pu. Steps of the
       negative-sequence reference to iq- = 0.2 pu and then to
       id- = -0.2 pu. With the bounds of doc/cc.rst, the error must be
       within 35 % of the step 25 ticks after it (tick value) and within
       25 % over the grid cycle that starts 320 ticks after it. Compared
       with the model.
     -
   * - ``top_nseq_zero``
     - Outer loop at SCR 6 with ``K_NEG`` 0 and a sag of phase a to 0.3 pu
       and phase b to 0.7 pu with a 30 degree jump for 160 ms. ``|V-|`` at
       the filter must exceed 0.1 pu, and ``|I-|`` of the grid current must
       be within 0.08 pu over the two cycles from 40 ms after the onset and
       within 0.04 pu over the two cycles from 100 ms (doc/cc.rst). No trip
       and no loss of sync. Compared with the model.
     -
   * - ``top_nseq_windup``
     - Host references at SCR 6, positive references at 0, link lowered to
       2 x 540 V and iq- = 0.5 pu held for 300 ticks, released by raising
       the link to 2 x 600 V. Held again at 2 x 540 V, then released by an
       iq- reference of 0.4 times the current that the limit left, so the
       error has reversed before the limit lets go. The positive sequence
       needs 1.00 pu of converter voltage and the negative sequence 0.15 pu
       at 0.5 pu, against a limit of 1.11 pu at 2 x 540 V and 1.23 pu at
       2 x 600 V. An iq+ of -0.5 pu alone would need 1.15 pu, so neither
       release could clear the limit with it. The limit must act in at least
       half the ticks of each hold, because the negative sequence builds up
       through the DDSRF filters. Each release must meet the cycle-mean
       bound of ``top_nseq_step`` and end with the limit clear, and every
       tick meets the integrator rule of ``top_windup``. The 25-tick bound
       is not applied, because the positive sequence moves as well and
       spoils the tick value. Compared with the model.
     - 17
   * - ``top_recover_1ph``
     - Outer loop at SCR 6, phase a to 0.2 pu for 110 ms. No tick after the
       return in which the cut turns the capacitive reference of imb_outer
       into an absorbing one (`Sag return and unbalanced export`_).
       Compared with the model.
     - 30
   * - ``top_export_unbal``
     - Outer loop at SCR 6, 0.8 pu of PV power on a link reference of
       1.85 pu, phase a to 0.5 pu for 150 ms with the cut acting. The 100 Hz
       part of the reference in use stays within 0.02 pu (`Sag return and
       unbalanced export`_). Compared with the model.
     - 32
   * - ``top_meas`` (``meas_calib``)
     - Host references at 0.4 and -0.2 pu on a stiff link. Offsets and
       non-unity gains are written to the voltage words of the sync bank
       and the current words of the cc bank and committed, and the OSR then
       steps to 200, 32, 256 and back to 128. In every tick the testbench
       calibrates the raw words of channels 0 to 8 as the schedules of
       doc/sync.rst and doc/cc.rst define it (normalise at the frame shift,
       subtract the offset in the same accumulation, multiply by the Q3.14
       gain at shift 14, each product rounded half up and saturated), with
       the active bank of the frame. The raw words are those that the
       reference sinc3 matched in the same frame. Every bit must equal the
       normalised, offset and calibrated registers of imb_sync at its done,
       the normalised registers of imb_cc at its done, the calibrated
       currents of imb_cc in clock F+60 (after step 33, before the registers
       are used again), and the observation words of codes 0 to 8
       (``u_ctrl.o_obs``, normalised channels by doc/regs_rec.rst) must
       equal the normalised values at the apex that ends the tick. At the
       end the recorder records channels 0, 3, 5 and 8 for 16 ticks, and
       the ring read through ``REC_INDEX`` and both data words must hold
       bits 27:12 of the normalised values.
       Compared with the model.
     -
   * - ``top_meas`` (``meas_pll_follow``)
     - PLL lock at 50 Hz with 0.3 pu of d current, then the grid source
       steps to 53.5 Hz, inside the clamp of 45 to 55 Hz. From 2,000 ticks
       after the step (the settling time of doc/sync.rst, Default tuning)
       the mean of omega over two grid cycles must be within 1e-4 pu of the
       grid, with no clamp, no loss of sync and ``LOCKED`` set in those
       cycles. The step response is printed beside that of the real-number
       chain below, and may touch the clamp. Compared with the model.
     -
   * - ``top_meas`` (``meas_pll_clamp``)
     - As above, then the grid steps to 57.5 Hz with ``los_ticks`` at
       4,000. In every clamped tick omega must equal ``freq_hi`` and the
       integrator r35 must not change. After 1,000 clamped ticks the grid
       returns to 50 Hz with the stage running. doc/sync.rst gives no figure
       for the overshoot after a clamp, so two real-number copies of its
       signal chain (DSOGI, sequence separation, Park, PI with clamp and
       prediction) run beside the chip from its registers before the step,
       fed with the source voltage of the plant at every apex. One holds its
       integrator while clamped and one keeps integrating. The overshoot of
       omega below 1.0 pu in the 1,600 ticks after the return must not
       exceed the mean of the two, and the stage must be locked and running
       at the end. Then the grid steps to 42.5 Hz with the reset
       ``los_ticks`` (1,600): omega at ``freq_lo``, integrator held, and
       ``loss_of_sync`` must rise in the tick in which the count of bad
       ticks of doc/sync.rst (Flags), kept by the testbench from r31, r32,
       the clamp flag and the bank, reaches ``los_ticks``. The stage must
       trip with ``FIRST_FAULT`` 12 (``FLT_LOS``) and ``GLB_STATUS`` bit 9,
       the outer gates low within 16 clocks of the flag and every gate
       within 16 clocks plus the dead time. A return after a trip is not
       judged, because the lightly damped filter of the plant rings with
       every gate off and the measured voltage then swings by up to 0.3 pu.
       Compared with the model.
     -
   * - ``top_meas`` (``meas_oc``, two runs)
     - Stiff link at 0.3 pu of d current, or at the zero reference of the
       bring-up with ``+oc_zero_ref``. Window of 0.5 of full scale
       (2,048 filter units) and ``HYST`` of 0.25. Channel 3 is driven to
       0.70 of full scale through the modulator offset, the trip is measured
       as in the protection cases (source 1 clock after the capture on
       channels 3 to 6, 2 on 7 and 8, outer gates within 16 clocks), then the
       input goes to 0.45 and 0.36, inside the band, where ``PROT_CMP`` must
       hold the bit and a clear must be refused, and to 0.15, where the bit
       must clear and the clear must be accepted. The same on channel 7 at
       -0.70, -0.45, -0.36 and -0.15. With ``OC_BLANK`` at 1,023 clocks,
       four pulses of 0.75 for 240 clocks start 40 clocks after an edge of
       phase a on channel 3; each must give a filter value beyond the window
       inside the blanking time and must not latch anything. With
       ``OC_BLANK`` 0 the same pulse must trip. Throughout, a model of the
       window rule follows every value of ``u_prot.u_sinc2`` with hysteresis
       and the blanking of doc/prot.rst, and the over-current bit of
       ``PROT_ACTIVE`` must agree with it four clocks after each value. A
       value within two clocks of either end of a blanking time takes the
       chip's state. Compared with the model.
     -
   * - ``top_meas`` (``meas_rec_sup``)
     - Outer-loop bring-up at SCR 6. The recorder is armed with
       ``TRIG_SUPERVISOR`` alone, ``PRE`` 200 and the slots ``|V+|``,
       omega, Iq+ and the state word, 600 ticks before a balanced sag to
       0.5 pu for 110 ms (the sag of the balanced-sag matrix). The trigger
       record must be the first apex at or after the first clock in which
       ``OUTER_STATE`` leaves NORMAL, ``REC_STATUS`` must show TRIGGERED
       with ``TRIG_INDEX`` 200 and then DONE once the other 311 records are
       written, with ``REC_TRIGGER`` and ``REC_DONE`` set. The ring is read
       through ``REC_INDEX`` and both data words and compared with the
       observation words of every apex, as in ``top_rec``, and written to
       ``rec.txt``. ``test.py`` compares the ``|V+|`` and omega slots of
       every record with bits 27:12 of r32 of imb_sync in the tick log and
       of r34 in the tick log of the tick before (the current copy of
       omega), and the state with its ``E`` record, requires NORMAL in every
       record before the trigger record and another state in it. The sag is
       then followed to NORMAL as in the matrix, with no trip and no loss of
       sync. Compared with the model.
     -
   * - ``top_rec_spare`` (``meas_rec_spare``)
     - Stiff link, host references of 0.4 and -0.2 pu, and the spare
       modulator (channel 11) driven at 0.6 of full scale and 450 Hz, so
       every channel carries a signal. ``REC_SELECT`` 0x0B00_0A0B (codes
       11, 10, 0 and 11) at the reset ``NORM``, armed in mid-tick, and the
       first 16 records read through ``REC_INDEX``. Every slot must hold
       bits 27:12 of its channel normalised by the Measurement unit page
       (OSR and normalisation), formed from the reference sinc3 word of the
       frame before the apex and the default ``NORM``, rounded half up at
       the shift as the engines do (Fault recorder page, Records). At least
       one channel 11 slot must be non-zero. 16 records, as
       ``meas_calib``. One run, 0.19 M clocks and about one CPU-second.
     -
   * - ``tb_selftest``
     - The models alone, below.
     -

Measurement and clamp results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from one plain run of ``make test-top_meas`` with
three jobs on this tree. Every tick log matched the model. The first runs
of the test failed ``meas_calib`` and ``meas_rec_sup``, because the
recorder page then called codes 0 to 11 the calibrated channels and did not
say which copy of omega is recorded. The design records the normalised
channels and the current copy of omega, the page now says so, and the two
checks follow the page.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 60

   * - Case
     - Result
     - CPU time
     - Figures
   * - ``meas_calib``
     - pass
     - 2.3 s
     - 193 ticks at OSR 128, 200, 32 and 256, with the reset and the
       committed gains. Every normalised, offset and calibrated register of
       imb_sync and imb_cc equals the calibration bit for bit (5,983
       values), every raw frame matches the reference sinc3, and the
       observation words of codes 0 to 8 and the 64 recorder slots read
       back hold the normalised values.
   * - ``meas_pll_follow``
     - pass
     - 42.1 s
     - Mean omega 3.3e-8 pu from the grid of 1.07 pu from tick 2,000 (bound
       1e-4). The step response peaks at the clamp for 20 ticks, as the
       real-number chain does.
   * - ``meas_pll_clamp``
     - pass
     - 65.7 s
     - Omega at the bound and the integrator unchanged in all 1,000 and
       1,600 clamped ticks. Overshoot after the return 0.044 pu, against
       0.038 pu for the chain with the integrator held and 0.061 pu for the
       winding one (bound 0.049 pu). Loss of sync in tick 1,729 of the low
       step, the tick of the rule, outer gates low 3 clocks and every gate
       163 clocks after the flag.
   * - ``meas_oc``, two runs
     - pass
     - 0.4 s each
     - Source 1 clock after the capture on channel 3 and 2 on channel 7,
       outer gates low 4 and 5 clocks after it. Clear refused at 0.45 and
       0.36 of full scale and accepted at 0.15. Every blanked pulse gave one
       or two values beyond the window and tripped nothing, and the pulse
       without blanking tripped. 3,042 and 3,282 values followed, no
       difference from the window rule.
   * - ``meas_rec_sup``
     - pass
     - 52.6 s
     - SAG 2.25 ms into the sag, trigger record with ``TRIG_INDEX`` 200
       (tick 1,769), DONE after 311 more records, the ring equal to the
       observation words of every apex. ``|V+|``, omega of the current copy
       and the state of every record equal the tick log (1,536 slots),
       NORMAL before the trigger record and SAG in it. Rode through with no
       trip and no loss of sync.

Model self-test
~~~~~~~~~~~~~~~

``tb_selftest`` checks the models against expectations that do not involve
the chip:

* modulators: DC inputs of 0, +-0.5 and +-0.85 within 4/R^2 of full scale at
  R = 32, 64 and 256, with and without jitter, and a 50 Hz sine within 2e-4
  of the float sinc3 average of the same input at R = 256 (the input aligned
  to the decimated bits within one bit, because the bits in flight in the
  isolators depend on where the edges fall against the clock); a stopped clock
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

Outer loop and ride-through
---------------------------

The outer-loop cases run the stage as it would run in the field. They leave
``HOST_REF`` clear, release the stiff source and feed the link from the PV
source with ``pv_isc`` = 500 A, about 0.5 pu of power at the link reference
of 2.0 pu (1,127 V). The link starts at the open-circuit voltage of 1,200 V
with the gates off. After lock, gate enable and the settling of the current
integrators described under Start-up, each case waits until the link is
within 1 % of its reference. The supervisor, the reactive curve and the
envelope keep their reset values (doc/regs_outer.rst), so a sag enters SAG
below 0.9 pu of ``|V+|``, injects -2 pu of iq+ per pu of depth and leaves
through 200 outer ticks of RECOVERY.

Sequence meter
~~~~~~~~~~~~~~

``measure_sequences(cycles)`` samples the plant eight times a tick over whole
grid cycles and forms the positive and negative sequence of the filter
voltage and of the grid current by a Fourier sum on the angle of the grid
source. The results are turned into the frame of V+, and the negative
sequence by the opposite angle, as imb_cc sees them. The peak phase current
is the largest fundamental amplitude of the three phases,
``|I+ a^-p + conj(I- a^-p)|``, which can never exceed ``|I+| + |I-|``.
``measure_negative_tick`` gives the negative-sequence current of a single
tick, with the positive sequence of the last full-cycle measurement removed
sample by sample, so that a step response can be followed tick by tick.

Balanced-sag matrix
~~~~~~~~~~~~~~~~~~~

``top_sag`` runs every required case of the matrix (an SCR and a retained
voltage) as a run of its own, so the four cases run as parallel jobs.
``top_sag_reported`` runs the five reported cases (SCR 3, and 0.2 pu
retained) with the same case and check. It carries a file named
``reported``, so ``make test`` and CI leave it out and ``make report`` runs
it, together with ``top_jump_scr3``. This keeps CI within its time on a
two-core machine. Each run brings the
stage up at its SCR, sags all three phases of the source to the retained
voltage for ``+sag_ms`` (110 ms), follows the recovery until the supervisor is
back in NORMAL (at most 200 outer ticks plus 25 ms) and waits another 40
ticks. The case rides through when, from the start of the sag to its end:

* ``u_ctrl.i_tripped`` was never high,
* ``LOSS_OF_SYNC`` was never flagged and the supervisor never reached TRIP,
* the supervisor entered SAG and ended in NORMAL, and
* ``GLB_STAT`` shows ``RUN`` and ``LOCKED`` at the end.

A run whose ``+retained`` lists several levels runs them in turn after one
bring-up, and a case that misses is then followed by a new bring-up. Every
case at SCR 6 or higher with 0.5 pu or more retained must ride through, or
the test fails. The other cases are reported, and ``top_sag_reported`` fails
only when a listed case has no result. Each case writes one line to
``sag.txt`` in its run folder. ``test.py`` prints the whole matrix with the
list of misses, and it fails when a case listed in ``runs`` has no line or
more than one. You can print the table again after a run with
``python3 dv/tests/top_sag/test.py build/top_sag``.

The sag lasts 110 ms because imb_sync flags loss of sync only after 1,600
bad ticks in a row (100 ms with the reset ``los_ticks``). A shorter sag
could hide a PLL that never regains its window. Three grid cycles would
cover the transients of the current loop and the PLL, and the link reaches
the open-circuit voltage of the PV source within a few milliseconds, so a
longer sag adds only steady state. The envelope of the reset bank allows
150 ms below 0.15 pu and 1 s below 0.45 pu, so no case of the matrix runs it
out.

Each run brings the stage up in about 1,650 ticks (800 to PLL lock, 250 of
settling and about 560 until the link is within 1 %) and then runs its case
in about 2,700 ticks (1,760 of sag, 800 of RECOVERY and the margins), so a
run simulates about 22 M clocks. The results of the matrix are given in the
README (``make test-top_sag`` for the required cases, ``make report`` for the
reported ones). The peak current there is the largest instantaneous
grid-side phase current from the start of the sag to the end of the case,
switching ripple and the transients at both edges of the sag included.

Start, restart and ride-through corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases live in ``imb_tb_cases_ride.svh``. They check the start of the
gates on a live grid, the limit allocation of imb_mod with its import
reserve, the integrator preset at gate enable and at a change of ``k_ff``,
and ride-through at the current limit. Every test has its own folder, so the
runs go to parallel jobs. Each case prints its figures as it runs and writes
one line per figure to ``ride.txt`` in its run folder::

   RIDE name=peak_grid_current_20ms_pu value=0.051234 bound=0.100000 kind=max required=1

``test.py`` of each folder reads these lines through
``dv/scripts/ride_check.py``. It fails on a line it cannot parse, on a figure
that the test expects and that is missing, and on a required figure outside
its bound, whatever the simulation decided. It then compares every tick log
of the run with the integer model. A test whose runs list ``+report`` prints
its misses and does not fail on them.

The cases use the reset banks of imb_cc, imb_mod and imb_outer and the reset
thresholds of imb_prot, with one exception. The bare-capacitor cases set
``DC_UV`` to 1.5 pu of the whole link (3,072 filter units), because the reset
value never trips and a link that drains must be seen as a trip. Where a case
needs settled integrators before its event, it brings the stage up as
described under Start-up and `Outer loop and ride-through`_. The start cases
do not, because the start itself is under test.

The peak grid current is the largest instantaneous grid-side phase current
of the plant (``i2_peak``), switching ripple included. The fundamental of the
peak phase current and ``|I-|`` come from the sequence meter over two grid
cycles. The DC-link settling rule is that of ``top_outer_windup``. The link
must stay within 2 % of its reference from 990 ticks on (doc/outer.rst,
Tuning, gives where this bound comes from), except in ``top_restart_voc``,
whose bound is derived from the reset gains below.

The 990 ticks are six time constants of the crossover of the DC-link loop
of doc/outer.rst, Tuning, for the former gains. The loop is
``L(s) = 315 (KP_DC + KI_DC / s) / s``, with the plant of 315 per second of
that page and ``KI_DC = KI_TS_DC / 250 us``, and the crossover w_c is where
``|L(j w_c)| = 1``:

``w_c^2 = (a^2 + sqrt(a^4 + 4 b^2)) / 2``, with ``a = 315 KP_DC`` and
``b = 315 KI_DC``, and the bound is ``6 / (w_c x 62.5 us)`` ticks.

The former ``KP_DC`` of 0.30 and ``KI_TS_DC`` of 1.76e-3 (7.04 per second)
give 97.2 rad/s and 988 ticks, and the 990 ticks were taken from the
rounded 97 rad/s of the outer page. The reset words of
the register package, ``KP_DC`` 0x5333 (1.3) and ``KI_TS_DC`` 0x1EB85
(0.120, 480.0 per second), give w_c = 506.8 rad/s and a bound of 189 ticks.
The testbench computes the bound from the package words and the plant and
stops with an error when it differs from 189, so a change of the reset gains
needs the bound derived again here.

.. list-table::
   :header-rows: 1
   :widths: 16 34 26 24

   * - Test
     - Stimulus
     - Bound
     - Run length and its source
   * - ``top_start_live``
     - Outer loop at SCR 6 on a stiff link at its reference (1,127 V). PLL
       lock with the gates off, then gate enable.
     - Peak grid current at most 0.1 pu in the first 20 ms. No trip.
     - 320 ticks (20 ms, the window of the bound), then 320 ticks more to
       catch a late trip.
   * - ``top_restart_voc``
     - Outer loop at SCR 6, PV source of 500 A. Host trip, 20 ms with the
       gates off while the PV source lifts the link to at least its
       open-circuit voltage (1,200 V), then a clear. Note that the filter
       currents at the trip charge the link further through the diodes,
       because the LCL filter of the plant is lightly damped.
     - Peak grid current at most 0.1 pu above the largest reference of
       imb_outer (``|I+|``) in the 20 ms after the clear, because the DC
       loop asks for ``KP_DC`` times the link error from the first tick.
       Link within 2 % of its reference from 189 ticks after the clear on
       (six time constants of the crossover of the reset gains, above).
       No trip.
     - 20 ms off (the idle link reaches 1 % of the open-circuit voltage in
       under 10 ms). 320 ticks after the clear, the longer of the inrush
       window and the bound of 189 ticks with 110 ticks to show the link
       stays.
   * - ``top_start_bare``
     - No PV source, link at the rectified line peak (976 V), ``Q_REF`` of
       -0.5 pu (capacitive) committed before the gates start.
     - Link within 2 % of its reference from 990 ticks after the enable on.
       No trip of any source, the under-voltage of 1.5 pu included.
     - 1,100 ticks after the enable (the settling rule).
   * - ``top_sag_bare``
     - As ``top_start_bare`` with ``Q_REF`` 0, link brought to its
       reference, then a balanced sag to 0.5 pu for 110 ms.
     - SAG entered, NORMAL at the end, link within 2 % of its reference from
       990 ticks after the sag on. No trip, no loss of sync.
     - 110 ms sag (the matrix sag, longer than the 100 ms loss-of-sync
       window). 1,100 ticks after the sag (the settling rule, which also
       covers the 800 ticks of RECOVERY).
   * - ``top_kff_commit``
     - Host references at SCR 6, stiff link of 2 x 600 V, id+ ramped to
       1.0 pu in ten steps of 20 ticks, then the integrators settled.
       ``k_ff`` committed from 0.5 to 1.0 and back. A single 1 pu step
       would hold the vector limit for about 200 ticks and wind the raised
       settling gain up.
     - Tick mean of the grid current within 0.05 pu (5 % of the reference)
       of the reference in every tick, before and after each commit.
     - 2,000 ticks after the settling, because the ramp turns the filter
       voltage by about 9.5 degrees and the PLL settles in about 2,000
       ticks (doc/sync.rst). Then 100 ticks before, 800 ticks (50 ms, two
       and a half grid cycles, in which the integral action must settle)
       after each commit.
   * - ``top_nseq_recover``
     - Host references at SCR 6, stiff link at a ``VLIM`` of 1.10 pu
       (2 x 536.7 V), iq+ of -1.0 pu, which the link cannot give, so the
       cut of imb_cc or the vector limit acts. Phase a to 0.3 pu for 150 ms.
     - ``|I-|`` at most 0.08 pu over the two cycles from 40 ms after the sag
       and 0.04 pu over the two cycles from 100 ms (the bounds of
       doc/cc.rst, taken from the end of the sag). The cut or the vector
       limit in at least half of the ticks after the sag. No trip.
     - 40 ms at the limit before the sag (the meter window), 150 ms sag (the
       hold of the phase-jump cases), 140 ms after it (the 100 ms bound and
       its window).
   * - ``top_jump_a3b7_k0``, ``top_jump_a3b7_kneg``, ``top_jump_a1_k0``,
       ``top_jump_a1_kneg``
     - Outer loop at SCR 6, PV source of 500 A. Phase a to 0.3 pu and b to
       0.7 pu with a 30 degree jump, or phase a to 0.1 pu with a 25 degree
       jump, each with ``K_NEG`` 0 and 2.5.
     - No trip, no loss of sync, SAG entered and NORMAL at the end. Peak
       grid current at most 1.1 ``IMAX`` from 40 ms after the onset to the
       end of the sag, and from 40 ms after the return to the end of the
       run. With ``K_NEG`` 0, ``|I-|`` at most 0.08 pu over the two cycles
       from 40 ms and 0.04 pu over the two cycles from 100 ms.
     - 150 ms sag (the case definition, which holds the 100 ms window inside
       the sag). Recovery until NORMAL, at most 200 outer ticks plus 25 ms,
       then 40 ticks (the rule of the balanced-sag matrix). No envelope
       breakpoint runs, because ``|V+|`` stays above 0.45 pu.
   * - ``top_jump_scr3``
     - The four sags above at SCR 3, one run per sag, under ``make report``.
     - As above, reported and not required.
     - As above.
   * - ``top_overmod_sag``
     - Outer loop at SCR 6. The PV source is removed, a 10 ohm load is
       placed on the link and ``VDC_REF`` falls from 2.0 to 1.7 pu over 200
       ticks, below the 1.73 pu that a 1.0 pu grid needs at the reset
       ``K_LIM``. After the hold ``VDC_REF`` returns to 2.0 pu.
     - In the hold, ``K_LIM (Vp + Vn)`` below the PCC voltage in at least
       100 ticks and the cut or the vector limit in at least 100 ticks,
       fundamental of
       the peak phase current within 1.05 ``IMAX``, peak grid current within
       1.1 ``IMAX``. After the return the cut and the vector limit must
       clear within 990 ticks, the grid current (tick mean in the frame of
       the capacitor voltage) must be within 0.05 pu of the references of
       imb_outer from 40 ticks after both clear, and the link must end
       within 2 % of its reference. No trip. The release counts the cut as
       the floating-point case ``overmod_sag`` does, because with the limit
       towards the anchor the vector limit clears as soon as the cut has
       made the references feasible, while the current still follows the
       cut and not the references of imb_outer.
     - 640 ticks of hold (two grid cycles for the meter). 1,100 ticks after
       the return (the settling rule).
   * - ``top_droop``
     - Outer loop at SCR 6 with ``OUTER_MODE.DROOP`` set. The grid source
       steps from 1.0 to 1.05 pu and back.
     - ``K_DROOP`` and ``V_REF`` read from the active copy equal their reset
       values. 200 ms after each step, the change of iq+ equals ``K_DROOP``
       times the change of ``|V+|`` at the filter within 10 %, both measured
       by the sequence meter in the frame of V+. SAG never entered, no trip.
     - 200 ms after the mode change and after each step (the time of the
       bound), then two grid cycles of measurement.

The plant needed no new element. The cases remove the PV source with
``pv_isc``, load the link with ``r_load`` and step the grid with
``grid_pu``.

The figures of these cases are given in the README with the make target
of each, and ``dv/known_issues.txt`` gives the reason of each failure. In the
phase-jump sags of an earlier design, which tripped, the plant kept a
fundamental grid current of more than 1 pu after the trip with every gate
off, which a diode bridge on a link above the line peak cannot carry. The
plant has not been checked against that case since.

Feasible references
-------------------

These cases live in ``imb_tb_cases_cut.svh`` and check the cut of the
positive-sequence references in imb_cc (doc/cc.rst) together with the hold
of imb_outer against it (doc/outer.rst) and the vector limit of imb_mod
towards the anchor of imb_cc (doc/mod.rst). Each one runs the whole chip
against the plant, as the other top-level tests do, and judges the grid
current of the plant. A reference that the link cannot carry is judged
against the current of the rule, which ``test.py`` computes from the plant
and from the specification, never from the outputs of the design.

Grid impedance
~~~~~~~~~~~~~~

The rule of imb_cc works on the source voltage that it estimates through the
grid impedance Z_g of the cc bank (``r_g`` and ``x_g``, reset 0). A case that
sets Z_g writes it as a host that knows its grid would, from the plant's
SCR and X/R, times the scale of the case:

* ``r_g = scale (1 / SCR) / sqrt(1 + (X/R)^2)`` and ``x_g = (X/R) r_g``,
  rounded to Q3.14.
* At SCR 6 and X/R 10 the grid is 0.016584 + j 0.165840 pu (words 272 and
  2,717), and at SCR 3 twice that.

The words are written after the bring-up and committed on their own.
``cut.txt`` records the values written, and ``test.py`` computes Z_g again
from the plant record and fails when the two differ by more than one Q3.14
step.

Current of the rule
~~~~~~~~~~~~~~~~~~~

``dv/scripts/ride_check.py`` computes the current of the rule for a filter
voltage v (a magnitude, so the d axis lies on it), a grid current i in the
same frame, a link Vp + Vn, a reference i* and the Z_g of the case:

#. ``VLIM = K_LIM (Vp + Vn)`` and ``VLIM' = max(0, VLIM - |v-| - d - v_margin)``,
   with d the damping share below.
#. ``v_s = v - Z_g i``, the source voltage seen through Z_g.
#. ``v* = v_s + Z i*`` with ``Z = r_ss + j x_dec + Z_g``.
#. Where ``|v*| > VLIM'``, the current is ``(v* VLIM' / |v*| - v_s) / Z``,
   otherwise i*.
#. Where that current is longer than ``IMAX - |I-|``, it is scaled radially
   onto that length.

With Z_g = 0 this is the rule on the filter voltage. The register values
are read from the reset column of doc/regs_cc.rst (``x_dec``, ``r_ss``,
``r_g``, ``x_g``, ``v_margin``, ``k_damp_lpf``), doc/regs_outer.rst
(``IMAX``, ``i_floor``) and doc/regs_mod.rst (``K_LIM``). ``test.py`` fails
when a value is missing, when ``K_LIM``, ``x_dec`` or ``IMAX`` differ from
the package reset values that the testbench used, and when Z_g does not
reset to 0. Every judged case runs on a balanced grid with zero
negative-sequence references and a stiff link, so ``|v-|`` and ``|I-|`` are
taken as zero and the link hold of imb_cc equals VLIM.

The damping share d is that of doc/cc.rst, taken from the plant. The
damping bound of the plant at each apex (Observation, below) passes the low
pass of the specification, with a gain of ``k_damp_lpf`` per tick, started
on the ticks recorded before the hold, and the rule of a tick uses the value
of the tick before. The steady state uses the mean of d over the judged
ticks. In a quiet hold this is about 0.01 pu, which costs about 0.03 pu of
current at the limit, but a current that swings along the limit rings the
filter and raises it. ``top_windup`` and ``top_cut_start`` take d as zero.

The rule is evaluated in two ways:

* In steady state, as the fixed point of the rule and the plant together at
  the fundamental. The grid source, the SCR with its X/R, L2 and R2 set the
  filter voltage for a grid current, and the rule sets the grid current from
  that voltage and that current. With Z_g equal to the grid's, v_s is the
  source plus the drop on L2, so the rule hardly moves with its own current.
  With Z_g = 0 the filter voltage moves with the current through the grid and
  L2, and only the fixed point of both is a steady state. ``test.py`` prints
  this current together with the converter voltage that L1, R1 and Cf then
  need, beside VLIM. The holds and the start are judged against it, and it
  decides whether the reference of a ``top_windup`` release is feasible.
* Per tick, from the tick mean of the filter voltage magnitude, the grid
  current (tick mean in the frame of the filter voltage) and the link of the
  plant. The share of ticks in which this rule cuts shows that a hold
  stays beyond the link, and the distance of each tick from it is reported.

The tolerance is 0.05 pu, the tracking bound of ``top_kff_commit``. It
covers the ripple left in a tick mean, the filters of imb_sync and imb_cc,
which work on the values of the tick before, and the angle error of the PLL,
which turns the current by about 0.02 pu per degree at 1 pu. With Z_g = 0
the rule turns an error of v+dq into a current error of that error over
``x_dec`` (0.01 pu of voltage gives about 0.07 pu of current), and at SCR 3
the loop through the grid and L2 has a gain of about 2.7, so that case has a
tolerance of 0.1 pu.

A hold is judged from hold tick 80, counted from 0 at the link step. The
plant itself cannot follow the rule at once. ``python3 -m imb_model.reach``,
run from ``dv/model``, searches the converter voltage of every tick within
VLIM of its link, with full knowledge of the plant, from the state that the
floating-point model of the law reaches before the step under the stimulus of
the test. Each tick is judged as the testbench judges it, by the mean of
eight samples of the grid current in the frame of the filter voltage,
against the fixed point of the rule and the plant that
``dv/scripts/rule_calc.py`` solves for the Z_g of the case. The damping share
is 0 unless you give it with ``--damping``. The distance counts from hold
tick 80 unless you give another tick with ``--first``, and ``--earliest``
also bisects for the first hold tick from which every tick can be kept
within the bound. The search is local, so a tick that it cannot reach is not
proved out of reach.

.. list-table:: Reach of the plant in the holds (``python3 -m imb_model.reach --earliest top_cut_hold top_cut_highgrid top_cut_zg_twice top_cut_scr3_zg0``, and ``--first 10`` for the tick-10 column)
   :header-rows: 1
   :widths: 22 10 22 14 14 18

   * - Test
     - Bound (pu)
     - Fixed point of the rule (pu)
     - Largest distance from tick 80 (pu)
     - Largest distance from tick 10 (pu)
     - First hold tick within the bound
   * - ``top_cut_hold``
     - 0.05
     - 0.7545 - 0.2286j
     - 0.000
     - 0.070
     - 11
   * - ``top_cut_highgrid``
     - 0.05
     - 0.9827 + 0.0862j
     - 0.000
     - 0.000
     - 0
   * - ``top_cut_zg_twice``
     - 0.05
     - 0.7517 - 0.2287j
     - 0.000
     - 0.068
     - 11
   * - ``top_cut_scr3_zg0``
     - 0.1
     - 0.7578 - 0.1826j
     - 0.000
     - 0.211
     - 14

At the damping share of 0.013 pu that ``top_cut_hold`` measured on the
design with Z_g (``--damping 0.013``), the fixed point moves to 0.7480 - 0.1913j pu
and the plant can be within 0.05 pu of it from hold tick 12. These ticks lie
after the 6.4 ticks that ``rule_calc.py`` gives as its time-optimal bound,
because that bound takes the whole inductance as one and leaves the
capacitor out. In ``top_cut_highgrid`` the search already moves the current
during the link ramp, before the rule cuts, so its tick 0 needs a controller
that knows the ramp in advance. Every hold is within the reach of the plant
from tick 80 with a wide margin, and the bound of 0.05 pu from tick 10 that
``top_cut_hold`` had before was beyond it. The lag of the reference in use,
which the rule above leaves out, comes on top of the plant. Both holds are
200 ticks long, and their drift is the distance between the mean currents of
ticks 80 to 89 and 190 to 199.

You can check these expectations with ``python3 dv/scripts/rule_calc.py``,
which works from the plant defaults and the reset words alone, without the
models and without ``test.py``. It solves the fixed point of the rule and the
plant of each hold and of the ``top_windup`` phases by Newton's method and
prints the converter voltage that the plant needs for that current, the
current that the plant carries at the voltage of the rule, and how far the
reference in use still is from the fixed point at hold tick 80 under the lag
of ``k_cut_lag``. For ``top_export_unbal`` it prints the link below which the
rule cuts the export in the sag and the 100 Hz swing of VLIM that the
negative-sequence power puts on the link. The damping share is 0 unless you
give it with ``--damping``, and a share of 0.013 pu moves the fixed point by
about 0.04 pu.

Observation
~~~~~~~~~~~

The cases read the cut exports of ``u_ctrl.o_cc_exp`` (``cut_d``,
``cut_q``, ``cut_d_act``, ``cut_q_act``, ``cut_ilim``, ``cut_valid``) in the
clock of ``u_ctrl.o_cc_done``, so every tick is sampled once after the cut
of that tick is written. A tick counts as cut when ``cut_valid`` is set and
either axis flag is set. A tick in which ``cut_valid`` is low at the done of
imb_cc is counted as not valid, and every case requires none in its
window. The vector
limit and the radial backstop come from ``u_ctrl.o_mod_exp`` (``limit_cur``,
``backstop_cur``) at the frame strobe, so they describe the tick before.

Besides ``ride.txt`` each run writes ``cut.txt``, one record per line:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Record
     - Contents
   * - ``P``
     - Plant values (SCR, X/R, grid source, L1, R1, Cf, L2, R2 in pu)
   * - ``L``
     - ``K_LIM``, ``IMAX`` and ``x_dec`` from the package reset values, and the
       voltage base
   * - ``C <phase> <tick> ...``
     - One tick: plant time, grid current (d, q), filter voltage, link,
       references, ``cut_valid``, both axis flags, ``cut_ilim``,
       ``cut_d``, ``cut_q``, vector limit, radial backstop and the damping
       bound of the plant at the last apex
   * - ``S``, ``W``, ``E``
     - Start, eight samples a tick and the limit at the end of each release
       of ``top_windup``
   * - ``F <name> <value>``
     - A figure whose bound ``test.py`` computes, and the ``r_g`` and
       ``x_g`` that a case wrote (``hold_r_g_pu``, ``commit_x_g_pu`` and so
       on), in pu

The damping bound of the plant is the bound that imb_mod puts on the
damping term of imb_cc (doc/mod.rst), applied to the plant at the apex:
``k_d`` times the capacitor current (L1 current less L2 current) less the
fundamental ``j c_f v`` of the filter voltage, in alpha-beta, with the reset
``k_d`` and ``c_f``. ``test.py`` prints its mean and largest value in a hold
beside the allowance of the rule.

``test.py`` fails on a line it cannot parse, and then replays every tick log
through the integer model, as the other whole-chip tests do.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 34 26 24

   * - Test
     - Stimulus
     - Bound
     - Run length and its source
   * - ``top_cut_hold``
     - Host references at SCR 6 with Z_g of the grid on a stiff link of
       2 x 650 V (VLIM 1.332 pu). The references are ramped to id 0.8 and
       iq -0.5 pu in ten steps of 20 ticks, the integrators are settled, and
       the PLL gets 2,000 ticks. Then the link steps to 2 x 540 V (VLIM
       1.107 pu), where the reference needs more voltage than the rule
       allows.
     - From hold tick 80, the grid current is within 0.05 pu of the steady
       current of the rule in every tick, and the means of ticks 80 to 89 and
       190 to 199 differ by at most 0.02 pu (no drift). The rule cuts in at
       least 90 % of those ticks. ``cut_valid`` in every tick. No trip.
     - 200 ticks of hold (80 ticks that the plant needs, see Current of the
       rule, and 120 judged). The ramp and the 2,000 ticks of the PLL come
       from ``top_kff_commit``, because the export turns the filter voltage
       by about 9 degrees.
   * - ``top_cut_scr3_zg0``
     - The hold of ``top_cut_hold`` at SCR 3 with Z_g left at 0, so the rule
       works on the filter voltage and its loop through the grid and L2 has
       a gain of about 2.7.
     - From hold tick 80, the grid current is within 0.1 pu of the fixed
       point of the rule at Z_g = 0 and the plant. The means of the first and
       last 10 of the last 50 ticks differ by at most 0.02 pu. Peak grid
       current at most 1.1 ``IMAX`` from two grid cycles after the step to
       the end. No trip.
     - 960 ticks of hold: two grid cycles (640 ticks) before the peak is
       measured, as in ``top_cut_sag1ph``, and one cycle (320 ticks) in
       which every phase passes its peak.
   * - ``top_cut_zg_commit``
     - The hold of ``top_cut_hold`` with Z_g left at 0. In hold tick 80 the
       plant's Z_g is written and committed alone.
     - From 80 ticks after the commit, the grid current is within 0.05 pu
       of the steady current of the rule with the new Z_g in every tick. No
       trip. The distance from the rule of Z_g = 0 in the 10 ticks before
       the commit is reported.
     - The 200 ticks of hold of ``top_cut_hold``: 80 before the commit, and
       120 after it, of which the first 80 are the settling bound and the
       last 40 are judged.
   * - ``top_cut_zg_twice``
     - The hold of ``top_cut_hold`` with Z_g at twice the plant's grid.
     - As ``top_cut_hold`` against the rule with that Z_g, without the drift
       figure.
     - 200 ticks of hold, as ``top_cut_hold``.
   * - ``top_cut_sag1ph``
     - Outer loop at SCR 6, the PV source raised to 900 A (0.99 pu of
       power at the link reference) and the link settled. Phase a to 0.1 pu
       for 150 ms.
     - No tick with the cut flag in the first 20 ms. Peak grid current at
       most 1.1 ``IMAX`` from 40 ms after the onset to the end of the sag,
       and from 40 ms after the return to the end of the run. SAG entered,
       NORMAL at the end, no trip, no loss of sync.
     - 150 ms sag (the hold of the phase-jump cases), recovery until NORMAL
       as in those cases.
   * - ``top_cut_night``
     - Bare capacitor (no PV source, ``DC_UV`` at 1.5 pu) at SCR 6, link
       brought to its reference with ``Q_REF`` 0. Then ``V_REF`` of 1.6 pu
       and ``OUTER_MODE.DROOP``, so the droop asks for about 1.2 pu of
       capacitive current, beyond ``IMAX``.
     - Link within 5 % of its reference in every tick of the second. SAG
       never entered, no trip of any source, no loss of sync.
     - 1 s (16,000 ticks, the case).
   * - ``top_cut_highgrid``
     - Host references at SCR 6 with Z_g of the grid, grid source at
       1.1 pu, stiff link of 2 x 600 V. The export is ramped to 1.0 pu as in
       ``top_cut_hold`` and the PLL settled. The link is lowered by one step
       a tick past the point where the cut acts, to 2 x 536.7 V (VLIM
       1.10 pu, the grid source voltage, so the cut acts whatever the
       allowances), and held.
     - From hold tick 80, the export (id) and the whole current are within
       0.05 pu of the steady current of the rule in every tick, and the
       means of ticks 80 to 89 and 190 to 199 differ by at most 0.02 pu. The
       rule cuts in at least 90 % of those ticks. The links at which the
       rule and imb_cc start to cut on the way down are printed. No trip.
     - 64 ticks of ramp, 200 ticks of hold: 80 ticks that the plant needs,
       as in ``top_cut_hold``, and 120 judged.
   * - ``top_cut_start``
     - Host references at zero, SCR 6, stiff link at the rectified line
       peak (2 x 488 V), where VLIM is about the grid voltage. PLL lock with
       the gates off, then gate enable.
     - Peak grid current in the first 20 ms at most the steady-state current
       of the rule plus 0.1 pu. ``test.py`` also prints the smallest
       absorbing current for which the converter voltage of the plant fits
       VLIM. No trip.
     - 320 ticks (20 ms, the window of the bound), then 320 ticks more to
       catch a late trip, as in ``top_start_live``.
   * - ``top_cut_jump20``
     - Outer loop at SCR 6, PV source of 500 A. Balanced sag to 0.5 pu with
       a 20 degree jump for 110 ms. At the return the source turns back by
       20 degrees, so v+q steps until the PLL follows.
     - No tick of the radial backstop in the sag nor from the return to the
       end. The ticks with the cut flag in the 100 ms after the return, and
       the last of them, are reported. SAG entered, NORMAL at the end, no
       trip, no loss of sync.
     - 110 ms sag (the matrix sag). 100 ms after the return for the PLL,
       then the recovery rule of the matrix.

Windup under the cut
~~~~~~~~~~~~~~~~~~~~

``top_windup`` keeps its stimulus: the -0.8 pu reactive reference at
2 x 540 V, the release by a link of 2 x 680 V, the second hold and the
release by a zero reference at 2 x 540 V. With the cut the vector limit of
imb_mod no longer holds in every tick, so the share of hold ticks at the
limit is reported and no longer required. What the hold requires instead is
that the reference stays beyond the link by the rule in at least 90 % of the
hold ticks. The integrator rule is still checked in every tick.

``test.py`` judges each release from the samples in ``cut.txt``. It first
computes from the plant whether the reference of the release is feasible by
the rule in steady state. A feasible release must come within the larger of
20 % of the step and 0.05 pu of the reference in 40 ticks, pass the step by
at most 5 % and end with the limit clear. A release whose reference is beyond
the link is judged in the same way against the current of the rule of each
sample, and the step ends at the mean of that current over the last 20
ticks. The 0.05 pu floor is the tracking tolerance above, because with the
cut the second hold can leave the current less than 0.25 pu from zero, and
20 % of such a step is within the ripple of one sample. The first release
must still start at least 0.1 pu from its reference. The overshoot is judged
only for steps of 0.1 pu or more.

With ``v_damp`` of 0.02 pu and ``v_margin`` of 0.014 pu, VLIM' at
2 x 540 V is 1.073 pu, and a zero grid current leaves the filter at the grid
source voltage of 1.0 pu, so the second release is judged against zero. The
converter voltage that zero grid current needs (0.995 pu, the filter
capacitor current through L1 included) is within VLIM as well, so the plant
can carry it.

From two grid cycles (40 ms) after each step of the stimulus up to the next
step, the peak grid current of the plant must stay within 1.1 ``IMAX``, the
bound of the sag cases. The steps are the link lowered to 2 x 540 V, the
reference of -0.8 pu, the link raised to 2 x 680 V, the link lowered again
and the zero reference. Each of the first four is followed by the next one
within 20 to 120 ticks (1.25 to 7.5 ms), so only the zero reference leaves
time after its two cycles. The case therefore keeps the zero reference on
until 80 ms after its step, two cycles for the transient and two cycles of
window, and ``test.py`` requires ``release2_peak_from_40ms_pu``. The steps
and their timing are those of the stimulus above, which is not changed.
With ``make test-top_windup`` the peak from 40 ms after the zero reference
was 0.143 pu on the design before the change of the control units, after
id had reached -1.21 pu in the judged 120 ticks, and 0.115 pu after the
change, where the current ends the judged ticks at -1.01 - 0.79j pu.

Results
~~~~~~~

The tests were run with ``dv/scripts/run_test`` on a tree whose imb_cc
drives the cut exports to zero and whose doc/regs_cc.rst has no rule words
yet, one plain run each on a shared machine. Every run reached its end and
every tick log matched the integer model. Each test fails, because
``cut_valid`` never rises and ``test.py`` finds no reset value of
``r_ss``. The rule figures below were computed by the same ``test.py`` with
the values proposed for the reset bank (``r_ss`` 0.005 pu, ``g_ss`` 0.2547,
``b_ss`` -7.1335, ``v_margin`` 0.014 pu, ``v_damp`` 0.02 pu).
``top_cut_hold`` and ``top_cut_highgrid`` have changed since (Z_g written,
judged from hold tick 80), so their rows are in the last table.

.. list-table:: Results on the design without the cut
   :header-rows: 1
   :widths: 18 12 12 58

   * - Test
     - Ticks
     - CPU time
     - Figures
   * - ``top_cut_sag1ph``
     - 5,514
     - 246 s
     - Export 0.976 pu before the sag. Peak grid current 1.116 pu in the sag
       and 1.012 pu after it (bound 1.1 pu). No trip, SAG and NORMAL.
   * - ``top_cut_night``
     - 17,292
     - 830 s
     - Link up to 1,416 V, 25.6 % above its reference (bound 5 %), vector
       limit in 15,994 of 16,000 ticks, iq -0.85 pu. No trip.
   * - ``top_cut_start``
     - 1,442
     - 82 s
     - Rule current 0.098 pu absorbing, bound 0.198 pu. Peak grid current
       0.109 pu. Radial backstop in 72 of the first 320 ticks.
   * - ``top_cut_jump20``
     - 4,672
     - 235 s
     - Radial backstop in none of the sag ticks and in 2 ticks after the
       return (bound 0). No trip, no loss of sync, SAG and NORMAL.
   * - ``top_windup``
     - 1,513
     - 62 s
     - Both releases feasible by the rule. The first never comes within
       20 % of its step in 120 ticks, the second drifts from -0.73 to
       -1.25 pu in id with the limit applied. Integrator rule met on every
       tick (worst 9.2e-7 pu).

The same tests were then run on the tree with the cut of imb_cc, the hold of
imb_outer and the reset values of doc/ (``r_ss`` 0.005 pu, ``g_ss`` 0.2549,
``b_ss`` -7.1331, ``v_margin`` 0.014 pu, ``v_damp`` 0.02 pu, ``I_FLOOR``
0.04 pu), again one plain run each. Every run reached its end, every tick
log matched the integer model, and ``cut_valid`` was set in every tick.

.. list-table:: Results on the first design with the cut
   :header-rows: 1
   :widths: 18 10 12 60

   * - Test
     - Result
     - CPU time
     - Figures
   * - ``top_cut_sag1ph``
     - fail
     - 188 s
     - No cut flag in the first 20 ms. Peak grid current 1.116 pu in the sag
       (fundamental 1.098 pu at 40 ms) and 1.012 pu after it. The cut never
       acts in the sag. No trip, SAG and NORMAL.
   * - ``top_cut_night``
     - pass
     - 554 s
     - Link within 3.72 % of its reference, cut in 15,996 of 16,000 ticks,
       iq -0.344 pu against -0.351 pu by the rule, vector limit in 6 ticks.
       No trip.
   * - ``top_cut_start``
     - fail
     - 46 s
     - Peak grid current 0.291 pu, bound 0.198 pu (rule 0.098 pu). With the
       gates off imb_cc already exports ``cut_q`` 0.556 pu, and ``cut_d``
       is -0.263 pu in the first tick after the enable.
   * - ``top_cut_jump20``
     - fail
     - 142 s
     - Radial backstop in 2 ticks after the return, the same as without the
       cut. No cut flag in the sag or in the 100 ms after the return.
   * - ``top_windup``
     - fail
     - 44 s
     - First hold off the vector limit. First release within 20 % after 88
       ticks (bound 40). The second hold is at the limit in 98 of 100
       ticks, and after the zero reference id drifts to -1.21 pu with the
       limit applied at the end.

On this tree ``make test-top_cut_sag1ph``, ``make test-top_cut_night`` and
``make test-top_cut_jump20`` pass. In the single-phase sag no tick has the
cut flag in the first 20 ms, and the peak grid current is 1.056 pu in the
sag and 0.939 pu after it. The radial backstop acts in one tick, which the
test reports and does not require. The night run keeps the link within
4.02 % of its reference with the cut in all 16,000 ticks and no tick at the
vector limit. The sag recovery with the 20 degree jump has no tick of the
radial backstop in the sag or after the return, and no cut flag after the
return. Every tick log matched the integer model, with a worst latency of
398 clocks.

The holds with the grid impedance were run with ``make test-top_cut_hold``,
``make test-top_cut_highgrid``, ``make test-top_cut_scr3_zg0``, ``make
test-top_cut_zg_commit`` and ``make test-top_cut_zg_twice``, one plain run
each on a shared machine, on a tree whose imb_cc has no Z_g yet. On that
tree the cc words 30 and 31 are still ``g_ss`` and ``b_ss``, so the Z_g that
a case writes becomes a wrong admittance (0.066 + j 0.663 for the grid of
SCR 6), and imb_mod still keeps d before q in its vector limit. Every run
reached its end, every tick log matched the integer model, and
``cut_valid`` was set in every tick.

.. list-table:: Results on the design without Z_g
   :header-rows: 1
   :widths: 18 10 12 60

   * - Test
     - Result
     - CPU time
     - Figures
   * - ``top_cut_hold``
     - fail
     - 73 s
     - Rule current 0.745 - 0.171j pu in steady state. The current drifts
       along the vector limit to a mean of 0.19 - 0.56j pu from tick 80, up
       to 0.898 pu from the rule, mean moving by 0.485 pu. Radial backstop in
       88 of 200 ticks. No trip.
   * - ``top_cut_highgrid``
     - fail
     - 75 s
     - imb_cc and the rule start to cut at links of 1,122.9 V and 1,120.9 V.
       Rule current 0.971 + 0.144j pu. The export falls to a mean of 0.30 pu
       (iq -0.34 pu), up to 1.239 pu from the rule, mean moving by 0.749 pu.
       The rule of each tick cuts in 88 % of the judged ticks. No trip.
   * - ``top_cut_scr3_zg0``
     - fail
     - 69 s
     - Rule current 0.752 - 0.144j pu at the fixed point. The current moves
       along the vector limit to -0.85 - 0.14j pu at tick 600, up to
       1.602 pu from the rule, and moves by 0.088 pu in the last 50 ticks.
       Peak grid current 0.815 pu from two cycles after the step (bound
       1.1 pu). No trip.
   * - ``top_cut_zg_commit``
     - fail
     - 67 s
     - 0.449 pu from the rule of Z_g = 0 (0.756 - 0.171j pu) before the
       commit, and up to 0.931 pu from the rule of the plant's Z_g
       (0.745 - 0.171j pu) from 80 ticks after it. No trip.
   * - ``top_cut_zg_twice``
     - fail
     - 70 s
     - Rule current 0.741 - 0.171j pu. Up to 0.914 pu from it from tick 80,
       on the same path as ``top_cut_hold``. No trip.

The same five tests, with ``top_cut_start`` and ``top_windup`` (whose rule
code they share), were then run on the tree with Z_g in imb_cc, the limit
towards the anchor in imb_mod and the clamp skip in imb_outer, one plain run
each started from one job file, so the simulator was built once. Every run
reached its end, every tick log matched the integer model, ``cut_valid`` was
set in every tick and nothing tripped.

.. list-table:: Results on the design with Z_g
   :header-rows: 1
   :widths: 18 10 12 60

   * - Test
     - Result
     - CPU time
     - Figures
   * - ``top_cut_hold``
     - fail
     - 61 s
     - Rule current 0.748 - 0.192j pu at a damping share of 0.013 pu. The
       current leaves the rule along the vector limit (197 of 200 ticks,
       radial backstop in 9) to a mean of 0.41 - 0.07j pu from tick 80, up
       to 0.490 pu from the rule, mean moving by 0.396 pu.
   * - ``top_cut_highgrid``
     - fail
     - 65 s
     - imb_cc flags a cut from a link of 1,111.0 V, the rule from 1,095.2 V.
       Rule current 0.978 + 0.111j pu. Vector limit in every hold tick, mean
       0.83 + 0.34j pu from tick 80, up to 0.324 pu from the rule and
       0.166 pu in id, mean moving by 0.169 pu.
   * - ``top_cut_scr3_zg0``
     - fail
     - 78 s
     - Rule current 0.753 - 0.150j pu at the fixed point. The current swings
       along the limit (vector limit in 517 of 960 ticks, radial backstop in
       51), up to 0.520 pu from the rule (tick 172), and the rule of each
       tick cuts in 65 % of the judged ticks. It ends at 0.76 - 0.12j pu
       and moves by 0.011 pu in the last 50 ticks. Peak grid current
       0.810 pu from two cycles after the step.
   * - ``top_cut_zg_commit``
     - fail
     - 61 s
     - From 80 ticks after the commit, a mean of 0.38 + 0.06j pu against
       0.750 - 0.204j pu, up to 0.496 pu from the rule.
   * - ``top_cut_zg_twice``
     - fail
     - 60 s
     - Rule current 0.745 - 0.191j pu. Mean 0.45 + 0.04j pu from tick 80, up
       to 0.612 pu from the rule.
   * - ``top_cut_start``
     - pass
     - 30 s
     - Rule current 0.040 pu, bound 0.140 pu. Peak grid current 0.124 pu.
       imb_cc cuts the zero reference to 0.26 pu of iq in the first tick
       after the enable.
   * - ``top_windup``
     - fail
     - 32 s
     - Run again on this tree with ``make test-top_windup``. Both holds
       beyond the link by the rule in every tick. The first release comes
       to at most 78 % of its step in 120 ticks and never within 20 % of
       it, and after the zero reference the current ends at -1.01 - 0.79j pu
       with the limit applied.

Sag return and unbalanced export
--------------------------------

These cases live in ``imb_tb_cases_limit.svh``. They run the stage under the
outer loop at SCR 6, as described under `Outer loop and ride-through`_, and
judge the reference in use of imb_cc, which is the reference of imb_outer
plus the cut, ``u = (id_p_ref + cut_d, iq_p_ref + cut_q)`` (doc/cc.rst,
Feasible reference). The references are sampled from ``u_ctrl.o_outer_exp``
at F, where the tick log writes its ``X`` record, and the cut from
``u_ctrl.o_cc_exp`` in the clock of ``u_ctrl.o_cc_done``, as under
`Observation`_. Every tick of a window goes to ``limit.txt`` in the run
folder as one record::

   U <phase> <n> <time> <id_ref> <iq_ref> <cut_d> <cut_q> <valid> <cut> <ilim> <state> <link> <pcc>

``cut`` is set when ``cut_valid`` and either axis flag are set, ``ilim`` is
``cut_ilim`` of a valid cut, ``state`` is the supervisor state and ``pcc``
the magnitude of the filter voltage of the plant in pu. ``test.py`` prints
the figures of ``ride.txt``, fails on a line it cannot parse and replays
every tick log through the integer model.

Return from a single-phase sag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_recover_1ph`` sags phase a of the source to 0.2 pu for 110 ms. ``|V+|``
falls to about 0.73 pu, so the supervisor enters SAG and the curve asks for
capacitive current. When the sag clears, the curve follows ``|V+|`` back up
until SAG is left, and RECOVERY ramps the curve value of the last SAG tick
back to ``Q_REF`` (0). A tick is absorbing when the reference of
imb_outer is capacitive (``iq_p_ref`` below 0) and the reference in use is
absorbing (``iq_p_ref + cut_q`` above 0). From the first tick after the
return to the end of the run the test requires:

* no absorbing tick,
* at least one tick with a capacitive reference, so that the check has run,
* ``cut_valid`` in every tick, and
* SAG entered, NORMAL at the end, no trip and no loss of sync.

The ticks with the cut flag after the return and the ticks in which the
supervisor went back from RECOVERY to SAG are reported. The sag lasts 110 ms, the sag of the balanced-sag matrix. It
outlasts the 100 ms window of loss of sync, and the filters of the
negative-sequence voltage settle well within it, so a share that is held
over the return is at its full value. ``|V+|`` stays above 0.45 pu, so no
breakpoint of the envelope counts. After the return the case follows the
recovery rule of the matrix. The capacitive reference exists only in SAG
and RECOVERY, so the window covers every tick of it after the return.

Export in an unbalanced sag
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_export_unbal`` raises the PV source to 0.8 pu of power at a link of
1.85 pu (``pv_isc`` 768 A), lowers ``VDC_REF`` from 2.0 to 1.85 pu in 20
steps of 10 ticks and waits until the link is within 1 % of 1,042 V. By the
rule of `Current of the rule`_, 0.8 pu of export on the 1.0 pu grid needs a
VLIM of about 1.05 pu, which this link gives (1.068 pu). Phase a then sags
to 0.5 pu for 150 ms. The negative-sequence voltage of about 0.17 pu is
taken from VLIM, VLIM' falls below the voltage of the export, the cut acts
and the link rises until the export fits. The negative-sequence power puts
a 100 Hz ripple of a few percent on the link.

``test.py`` measures the 100 Hz part of the reference in use from the
``U`` records of exactly ten periods of 100 Hz (1,600 ticks), from the
first tick 40 ms after the onset (two grid cycles, as in the other sag
bounds) to 140 ms. For each axis it forms the DFT coefficient at 100 Hz,
``X = (2 / N) sum u(n) exp(-j 2 pi n / 160)`` over the N ticks, and the
figure is the largest length over one period of the vector
``(Re(X_d e^(j w t)), Re(X_q e^(j w t)))``. The test requires:

* the 100 Hz part of the reference in use at most 0.02 pu,
* the cut flag in at least 90 % of the ticks of the window, without which
  the case would not measure the cut,
* ``cut_valid`` in every tick, SAG entered, no trip and no loss of sync.

The 100 Hz part of the references of imb_outer alone, the ripple of the
link and the export before and in the sag are reported. The DC-link loop
passes the link ripple to id+ through ``KP_DC``, and a deep cut removes that
part again, because the reference in use then depends on the reference only
through its angle.

Results
~~~~~~~

Both tests were run on the tree before the change of the control units
(VLIM' of imb_cc from the link of this frame and the filtered ``|v-dq|``),
one plain run each on a shared machine with
``make test-top_recover_1ph`` and ``make test-top_export_unbal``. Every run
reached its end and every tick log matched the integer model.

.. list-table:: Results before the change of the control units
   :header-rows: 1
   :widths: 18 10 12 60

   * - Test
     - Result
     - CPU time
     - Figures
   * - ``top_recover_1ph``
     - pass
     - 91 s
     - No absorbing tick. The reference is capacitive in the first 59 ticks
       after the return, while SAG lasts and the curve follows ``|V+|`` up,
       and RECOVERY then ramps from a curve value of 0. Cut flag in 595 of
       1,000 ticks, no return to SAG, no trip.
   * - ``top_export_unbal``
     - fail
     - 78 s
     - 100 Hz part of the reference in use 0.045 pu (bound 0.02), 0.044 pu
       of it from the cut and 0.010 pu in the references of imb_outer. Cut
       flag in 745 of 1,600 ticks (bound 90 %). Link at 1,090 V with a
       100 Hz ripple of 4.3 %, export 0.79 pu before and in the sag. No
       trip.

The same tests were then run on the tree with the changed control units:
the cut of imb_cc between the apex and the sample on the source voltage
behind ``r_g`` and ``x_g``, VLIM' from a banded link hold, the filtered
``|v-dq|`` and the filtered damping share, the limit of imb_mod towards the
anchor, and the clamp skip of imb_outer. Every run reached its end and every
tick log matched the integer model.

.. list-table:: Results after the change of the control units
   :header-rows: 1
   :widths: 18 10 12 60

   * - Test
     - Result
     - CPU time
     - Figures
   * - ``top_recover_1ph``
     - pass
     - 86 s
     - No absorbing tick. The reference is capacitive in 67 ticks after the
       return, and the reference in use then has at most -0.021 pu of q
       (capacitive). Cut flag in 609 of 1,000 ticks, no return to SAG from
       RECOVERY, no trip.
   * - ``top_export_unbal``
     - fail
     - 97 s
     - 100 Hz part of the reference in use 0.028 pu (bound 0.02), 0.028 pu
       in the cut and 0.021 pu in the references of imb_outer. Cut flag in
       706 of 1,600 ticks (bound 90 %). Link at 1,080 V with a 100 Hz
       ripple of 3.9 %, export 0.79 pu before and in the sag. No trip.

``top_export_unbal`` was run once more with the DC-link gains of the outer
page (``KP_DC`` 1.3 and ``KI_TS_DC`` 0.120, an eighth of it in SAG and
RECOVERY) on the same control units, with ``make test-top_export_unbal``.
The run reached its end and its tick log matched the integer model.

.. list-table:: Results with the DC-link gains of the outer page
   :header-rows: 1
   :widths: 18 10 12 60

   * - Test
     - Result
     - CPU time
     - Figures
   * - ``top_export_unbal``
     - fail
     - 53 s
     - 100 Hz part of the reference in use 0.023 pu (bound 0.02), 0.022 pu
       in the cut and 0.018 pu in the references of imb_outer. Cut flag in
       579 of 1,600 ticks (bound 90 %). Link at 1,089 V with a 100 Hz
       ripple of 3.7 %, export 0.80 pu before and 0.78 pu in the sag. No
       trip.

The reference of imb_outer settles at the edge of the cut, because its
integrator takes every step that the cut leaves it, and there the current
limit (``IMAX`` less the measured ``|I-|``) lies only about 0.01 pu above the
current of the export. VLIM' of imb_cc still moves with the link ripple
inside its band, so the cut flag toggles at 100 Hz and the cut carries most
of the 100 Hz part. The floating-point model of the case
(``export_unbal_outer`` of ``make test-model_ride``) shows the same.

Protection and trip bus
-----------------------

The protection cases live in ``imb_tb_cases_prot.svh`` and run against
imb_prot as doc/prot.rst specifies it. Each case brings the stage up without
waiting for PLL lock, on a stiff link, at a d-axis reference of 0.3 pu. A
trip is then caused from outside the chip wherever the pins allow it, and the
testbench follows the unit clock by clock.

Trip measurement
~~~~~~~~~~~~~~~~

The source clock s is the first clock in which the bit of the source is set
in ``u_prot.o_stat.active`` (``PROT_ACTIVE``). The testbench also predicts s
on its own and reports a difference as an error:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Source
     - Predicted source clock
   * - Desat input
     - Pin clock c plus 2 + ``DESAT_GLITCH``. The prediction runs the
       deglitch count on the pin delayed by two clocks and restarts it in
       every clock that the blanking after a turn-on of the switch pair
       (seen on ``o_gate``) covers.
   * - Trip input
     - Pin clock plus 2 + ``TRIP_GLITCH``.
   * - Host trip
     - The clock of the ``GLB_CTRL.HOST_TRIP`` pulse, two clocks after the
       write starts.
   * - Modulator clock, stuck channel, saturation
     - The clock in which ``o_clk_missing``, ``o_stuck`` or ``o_sat`` of
       imb_sdm rises.
   * - Overrun, watchdog
     - The clock of ``o_overrun_evt`` or ``o_watchdog_evt`` of imb_seq.
   * - Over-current, DC limits
     - One clock after the last bit capture (``u_prot.i_bit_push``) for
       channels 3 to 6, two clocks for channels 7 to 10.

After every trip the testbench waits 16 clocks plus the maximum dead time and
checks that:

* every outer gate is low within 16 clocks of s and every gate within 16
  clocks plus the dead time, and no gate rises from s + 3 on,
* ``PROT_FAULT`` shows ``FIRST`` and ``TRIPPED``, ``PROT_LATCHED`` has the
  source bit, and ``GLB_STAT`` shows ``TRIPPED``, ``GATES_OFF``,
  ``FIRST_FAULT`` and no ``RUN``,
* ``GLB_STATUS`` has ``FAULT`` and ``TRIP``,
* ``o_trip`` is high exactly when a source other than the trip input is
  latched.

A source that refuses a clear is then cleared while it is still active. The
clear must be refused, with ``CLEAR_REFUSED`` and its status bit set and the
latch unchanged. After the stimulus is removed the clear must be accepted in
the clock of the ``i_clear`` pulse of imb_prot, ``o_trip`` must fall in the
next clock and the stage must run again after the settling time. At the end
of a case the worst latency of every source is printed. A trip in which no
outer gate was high at s is marked, because it measures nothing.

Cases
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test (``+case``)
     - Stimulus and checks
   * - ``top_prot_sources`` (``prot_sources``)
     - Every desat input. Desat pulses of ``DESAT_GLITCH`` and one more
       clocks (only the second trips), and a trip-input pulse of
       ``TRIP_GLITCH`` clocks (ignored). The trip input, with a clear while it
       is held, which must latch it again in clock t + ``SETTLE`` + 1 after
       the clear pulse t. Desat and trip input in one clock, and desat and
       host trip in one clock (``FIRST`` is desat), a host trip followed by a
       desat (``FIRST`` stays host trip), a host trip with ``o_irq`` enabled
       for ``FAULT``, and a clear with a host trip in one write. Over-current on channels 3 to 8, high and low,
       with sensor offsets of 0.6 of full scale against a window of 1 pu,
       and from the plant current of 0.3 pu against a window of 0.15 pu.
       Over-voltage on channels 9 and 10. Under-voltage with the gates off
       (comparator set, nothing latched), at gate enable and while running,
       with a clear while it is present, which a stopped stage accepts before
       it trips again. A stopped modulator clock, with ``SD_CLK_MISSING`` and
       the refused clear. Channel 0 forced high until it is stuck (saturation
       disabled meanwhile). Channel 1 saturated. An overrun from a latency
       limit of 100 and a watchdog from a frame timeout of 100. A disabled
       desat and host trip, which must neither latch nor show in
       ``PROT_ACTIVE``. Loss of sync from ``V_MIN`` = 2 pu and
       ``LOS_TICKS`` = 2, then a clear and a restart with the reset values.
   * - ``top_prot_commit`` (``prot_commit``)
     - A new ``kp`` and ``id_ref`` are committed after an apex, and a desat
       trip is placed 1,500 and 1 clocks before, in and 1 clock after the
       apex that applies them, then an over-current trip before it. The
       commit must reach the active bank in the clock after the apex and
       the first frame after it, as in ``top_commit_trip``, and the clear
       restarts the stage on the new bank.
   * - ``top_prot_loop`` (``prot_loop +trip_loop``)
     - ``o_trip`` drives ``i_trip_n``. A desat trip also latches the trip
       input. The clear is refused while the desat is active and accepted
       after it, the settling time runs, the bus is idle at its end and the
       stage restarts. With ``SETTLE`` = 2 the echo of the own ``o_trip``
       latches the trip input three clocks after the clear, with
       ``SETTLE`` = 3 it does not. A bus held by another stage trips the
       stage, and a clear while it is held latches again after the settling
       time. A reset under a desat trip leaves ``PROT_FAULT`` at 0x400
       (settling) in the first clock after the reset and no echo. A desat
       held through a reset latches again. A reset during a settling time of
       3,000 clocks starts the 65,535 clocks of a reset afresh. A bus held
       through a reset latches after those 65,535 clocks. The stage restarts
       at the end.
   * - ``top_dual``
     - Two chips, each with its own host, modulators, plant and gate
       monitor, on one bus: ``i_trip_n`` of both is low while either
       ``o_trip`` is high. A desat on stage 0 trips stage 1 through the bus
       2 + ``TRIP_GLITCH`` clocks after ``o_trip`` of stage 0 rises. Stage 1
       is cleared while stage 0 holds the bus and latches again after the
       settling time, then both are released and restart. Local faults on
       both stages are cleared in one clock, and then one after the other,
       where the first one cleared trips again on the bus. A reset of stage 0
       while stage 1 holds the bus latches the trip input after the settling
       time of the reset.
   * - ``top_rec`` (``rec``)
     - Recorder registers after reset, ``TRIGGER`` with ``ARM`` from IDLE
       (ignored) and ``ARM`` = 0. A host trigger after 600 ticks, so after
       the ring wrapped, with ``PRE`` = 100. A fault trigger (host trip)
       60 ticks after arming with ``PRE`` = 200, so before ``PRE`` records.
       Each ring is read back through ``REC_INDEX`` and both data words and
       compared record by record with the testbench log of ``u_ctrl.o_obs``
       in every apex clock (``u_pwm.o_apex``), with the compare values taken
       from the shadow set that the apex loads and the state word from the
       supervisor state and the trip. ``TRIG_INDEX``, the states, the
       ``REC_TRIGGER`` and ``REC_DONE`` status bits and the stop after the
       last record are checked. A data read with its setup clock on an apex
       must take exactly two wait states and return the record written in
       that apex. A reset while recording returns the state, the index and
       the configuration to their reset values from the first access after
       it.
   * - ``top_prot_los`` (``prot_los``)
     - From reset, after the settling time of 65,535 clocks, with
       ``GATE_EN`` 0: ``los_ticks`` 10 and ``v_min`` 1.5 pu committed, so
       every tick is bad. Within 20 ticks of the commit (``los_ticks`` and
       10 ticks of margin) ``GLB_STATUS.LOSS_OF_SYNC``, ``PROT_LATCHED``
       0x1000 alone, ``FIRST_FAULT`` 12 with ``TRIPPED`` and ``o_trip``
       must all be seen, and then the gates must be off (Protection page:
       ``FLT_LOS`` is an event source that acts whatever the host has
       enabled). A host clear while ``loss_of_sync`` still holds must be
       accepted as the Clear and trip bus section gives. The state two
       ticks after the clear and four ticks after a later ``GATE_EN`` is
       printed and must be consistent: tripped with a latched source,
       ``o_trip`` high and no ``RUN``, or running with nothing latched and
       gate edges. Whether a flag that is already set raises a new event
       is not stated on the pages, so either outcome passes. The same
       sequence from a new reset with ``GATE_EN`` 1 must meet the same
       bound. One run, 0.28 M clocks and about two CPU-seconds when it passes.

Protection results
~~~~~~~~~~~~~~~~~~

The figures below come from one run of each test built for coverage on this
tree (the jobs of ``make COV=1 test``, started with the other tests of a
subset), on a machine shared with other builds.
Every source that met a high outer gate turned it off 3 clocks after the
source asserted, against the bound of 16, and every gate was low 163 clocks
after it (3 plus the dead time of 160).

.. list-table::
   :header-rows: 1
   :widths: 20 12 14 12 42

   * - Test
     - Ticks
     - Simulated clocks
     - CPU time
     - Figures
   * - ``top_prot_sources``
     - 143
     - 0.73 M
     - 5.7 s
     - 36 trips from 12 sources. Desat and trip pin to outer gates low 13
       clocks at a deglitch count of 8. Comparator source 1 clock after the
       capture on channels 3 to 6 and 2 clocks on channels 7 to 10.
   * - ``top_prot_commit``
     - 54
     - 0.27 M
     - 2.4 s
     - Every commit active in the clock after its apex, and the stage
       restarted on the new bank after each of the five trips.
   * - ``top_prot_loop``, two runs
     - 69 each
     - 0.36 M each
     - 2.8 and 3.2 s
     - Echo at ``SETTLE`` = 2 only. Held desat latched 13 clocks and a held
       bus 65,537 clocks after the reset pin rose.
   * - ``top_dual``, two runs
     - not printed
     - 0.29 M each
     - 9.5 and 8.8 s
     - The second stage latches the trip input 10 clocks after the first
       raises ``o_trip``.
   * - ``top_rec``
     - 1,560
     - 7.81 M
     - 59.3 s
     - Two rings of 512 records equal to the apex log, two wait states for a
       read on an apex.

The interlock source cannot be reached from the pins, because the sequencer
of imb_pwm never asks for a forbidden state. ``make test-pwm``
(``+case=fault``) drives forbidden requests into the gate stage and checks
the interlock error, and ``make test-prot`` (``+case=sources``) latches that
error as a fault and checks the trip. The supervisor source is tripped by
``top_sup_trip``.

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
     - startup, profile, overshoot, reset, osr, osr_short, osr_t512,
       overmod, dclink, watchdog,
       commit_trip, windup, sag_matrix, outer_windup, outer_overmod,
       precharge, sup_trip, nseq_limit, nseq_zero, nseq_step, nseq_windup,
       start_live, restart_voc, start_bare, sag_bare, kff_commit,
       nseq_recover, jump, overmod_sag or droop
   * - ``+case=NAME`` of the measurement cases
     - meas_calib, meas_pll_follow, meas_pll_clamp, meas_oc, meas_rec_sup
       or meas_rec_spare, and ``+oc_zero_ref`` to run meas_oc at the zero
       reference of the bring-up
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
   * - ``+scr=X``, ``+retained=A,B,..``, ``+sag_ms=T``
     - SCR, retained voltages in pu and sag length of a sag_matrix run (6,
       0.8,0.5,0.2 and 110)
   * - ``+case=NAME`` of the protection cases
     - prot_sources, prot_commit, prot_loop, rec or prot_los
   * - ``+case=gate_time``, ``+case=gate_sync``
     - the dead-time and minimum-pulse case and the carrier-sync case
   * - ``+case=apb``, ``+apb_trace``
     - the APB port case, and with ``+apb_trace`` one line per transfer with
       its setup clock, wait clocks and the resets and record writes it met
   * - ``+trip_loop``
     - ``o_trip`` drives ``i_trip_n`` together with the ``trip_n`` variable
       of the case
   * - ``+jump_cases=N,..``, ``+report``
     - rows of the phase-jump table of a jump run (0 to 3, in the order of
       the ride-through table), and figures reported instead of required

Run lengths and speed
---------------------

Every top-level run settles the stage, applies its event (a sag, a step or a
limit) and then follows the recovery for as long as its own bound needs. These
lengths come from the envelope, the supervisor and the bounds of the
specification, as the table below gives them, and never from the speed of the
simulation. A tick is 62.5 us. The outer-loop bring-up consists of PLL lock
(about 800 ticks with the reset bank), 250 ticks of integrator settling, the
wait until the link is within 1 % of its reference (at most 1,200 ticks,
about 560 in the sag runs) and 40 more ticks.

.. list-table:: Run lengths of the top-level cases
   :header-rows: 1

   * - Test
     - Settling before the event
     - Event
     - Recovery and checks
     - Source of the lengths
   * - ``top_sag``
     - outer-loop bring-up
     - balanced sag of 110 ms (1,760 ticks)
     - until the supervisor is in NORMAL, at most 200 outer ticks plus
       25 ms, then 40 ticks
     - The sag outlasts the 1,600 bad ticks (100 ms) after which imb_sync
       flags loss of sync with the reset ``los_ticks`` and stays inside the
       reset envelope (150 ms below 0.15 pu, 1 s below 0.45 pu). RECOVERY
       lasts ``OUTER_RAMP``, 200 outer ticks (doc/outer.rst).
   * - ``top_sup_trip``
     - outer-loop bring-up, envelope breakpoint 0 at 10 ms below 0.5 pu
     - balanced sag to 0.2 pu for 60 ms
     - trip event within 50 ms, 20 ms after the sag, a clear and 408 ticks
     - The sag outlasts the 10 ms of the breakpoint. The link must recover
       within the 400 ticks of the test.
   * - ``top_nseq_limit``
     - outer-loop bring-up
     - phase a at 0.1 pu with a 25 degree jump for 120 ms
     - 80 ms
     - The peak phase current is measured over two cycles from 40 ms into
       the sag.
   * - ``top_nseq_zero``
     - outer-loop bring-up
     - phases a and b at 0.3 and 0.7 pu with a 30 degree jump for 160 ms
     - 80 ms
     - The bounds of doc/cc.rst hold over the two cycles from 40 ms and
       from 100 ms into the sag.
   * - ``top_outer_windup``
     - outer-loop bring-up
     - ``IMAX`` at 0.3 pu for 400 ticks
     - 1,100 ticks
     - The link must be within 2 % from 990 ticks (doc/outer.rst,
       Tuning).
   * - ``top_outer_overmod``
     - outer-loop bring-up
     - ``Q_REF`` of -1.0 pu for 300 ticks
     - 400 ticks
     - The link must come back within the 400 ticks of the test.
   * - ``top_outer_precharge``
     - gates off for 1,600 ticks
     - gate enable
     - 40 ticks
     - The PV source charges the link from 600 V to about 1,200 V.
   * - ``top_profile``
     - PLL lock and 250 ticks
     - 400-tick profile with a balanced and an unbalanced sag of 4 ms each
     - none
     - The 400-tick profile run of the requirements.
   * - ``top_overshoot``
     - PLL lock, 250 and 40 ticks
     - current step of 0.5 pu
     - 200 ticks, final value over the last 50
     - The step reaches 90 % in about 2.6 ms (42 ticks).
   * - ``top_windup``
     - PLL lock, 250 and 20 ticks
     - two holds of 100 ticks at the vector limit
     - 120 ticks after each release, and the zero reference kept to 80 ms
       (1,280 ticks) after its step
     - The error must be within 20 % after 40 ticks and the limit clear
       after 120 ticks. The peak grid current is judged from two cycles
       after a step, over two cycles.
   * - ``top_recover_1ph``
     - outer-loop bring-up, 20 ms of sequence meter
     - phase a at 0.2 pu for 110 ms (1,760 ticks)
     - until the supervisor is in NORMAL, at most 200 outer ticks plus
       25 ms, then 40 ticks
     - The sag of the balanced-sag matrix, which outlasts the 100 ms
       loss-of-sync window. ``|V+|`` stays above 0.45 pu, so no envelope
       breakpoint counts. The capacitive reference ends with RECOVERY, so
       the recovery rule of the matrix covers every tick of it.
   * - ``top_export_unbal``
     - outer-loop bring-up, 200 ticks of ``VDC_REF`` ramp, the wait until
       the link is within 1 % (at most 1,200 ticks) and 40 ticks, 20 ms of
       sequence meter
     - phase a at 0.5 pu for 150 ms (2,400 ticks)
     - none, the run ends with the sag
     - The hold of the phase-jump cases. The judged window starts 40 ms
       (two cycles) after the onset and holds ten periods of 100 Hz
       (1,600 ticks), up to 140 ms.
   * - ``top_nseq_step``, ``top_nseq_windup``
     - PLL lock, 250 and 40 ticks
     - two steps, or two holds of 300 ticks at the limit
     - 320 ticks and one grid cycle after each step or release
     - The bounds of doc/cc.rst at 25 ticks and over the cycle from 320
       ticks.

The other top-level cases apply no sag, and their lengths are given in the
table of cases above.

Speed
~~~~~

The whole chip with the plant, the modulators, the monitor and the logger is
simulated with Verilator ``--timing``, so every process that waits is a
coroutine, and the cost of the testbench lies mostly in the scheduling of
those processes. The testbench keeps it small:

* The plant is stepped once per modulator bit (50 ns) in the clocked
  process that samples the gates, so an edge inside a step counts for its
  exact number of clocks without a process of its own.
* The isolator delays of the modulator bank are timed events, applied at the
  falling clock edge before their time (see Modulators), so
  no process is started per edge and no time step is added between clock
  edges.
* A process that idles until a variable changes waits with
  ``while (!cond) @(var)``. Verilator 5.052 resumes a process blocked in
  ``wait (cond)`` in every time step to evaluate the condition.
* Verilator checks every distinct event control of the testbench in every
  pass of its active region, whether or not a process waits on it. The
  testbench therefore tests its conditions in a loop on ``@(posedge clk)``
  in place of ``iff``, and the request processes of the case files all wait
  on one counter (``handshake``), which leaves four event controls.
* All host transfers run in one process of the APB host, and each case is
  forked from the main process. A task that waits is expanded at every call
  site, and this keeps every simulator function small enough to compile in
  parallel.
* The tick logger passes its records to the formatting functions by
  reference. A dynamic array passed by value becomes a local of the clocked
  block, with its arrays allocated and freed on every clock.
* The cover points under ``dv/coverage`` and those of ``imb_mod``,
  ``imb_sdm`` and ``imb_sdm_dec`` are counted with immediate covers in one
  clocked block per module (see Cover points).

Nothing of the chip or the plant is left out. The runs keep ``--x-initial
unique``, ``+verilator+rand+reset+2`` and every assertion.

The figures below were measured on an earlier tree with the simulator of
``make test-top_dclink`` (or ``make COV=1 test-top_dclink``) and have not
been measured again. The 30-tick run
(``+ticks=30``, 240,000 clocks) was counted under callgrind, because the CPU
time of one run on the shared machine varies by up to 40 % with the load. The
300-tick run (1.57 M clocks) was timed with both builds at the same time.
Note that the 30-tick run is also the training run of the whole-chip build
(Build rules below). A case outside the training, the run of
``make COV=1 test-top_overshoot`` (6.47 M clocks), took 48.4 CPU-seconds.

.. list-table:: Whole-chip simulation speed
   :header-rows: 1

   * - Build
     - Instructions, 30-tick run
     - CPU time, 300-tick run
     - Clocks per CPU-second
   * - Plain
     - 4.94 G
     - 9.1 s
     - 173,000
   * - Built for coverage
     - 6.26 G
     - 11.4 s
     - 138,000

The chip, not the testbench, takes most of the time. In the 30-tick run of
the plain simulator of ``make test-top_dclink`` under callgrind (5.18 G
instructions on the tree before the change below), 64 % went to the merged
clocked blocks of chip and testbench, 13 % to the sampling for the chip's
concurrent assertions and 11 % to the active region. A build of the same
sources with Verilator's ``--prof-cfuncs``, which keeps every always block in
its own function, puts 0.64 G of its 14.7 G instructions in the testbench.
The gate monitor and the modulator bank took 0.12 G each, the protection
recorder of the case file 0.10 G, the plant 0.08 G and the tick logger
0.05 G, and the formatting of the logger, the libm calls of the plant and
the DPI call were each below 0.02 G. The gate monitor and the desat
predictor now skip the clocks on which no gate, pin or count changes, which
takes the 30-tick run to 5.05 G instructions (2.5 % fewer). The CPU times
do not resolve that against the load of the shared machine. Before and
after, ``top_dclink`` took 4.7 and 4.2 s (least of four runs of the two
simulators side by side), and the least of two runs was 24.2 and 22.3 s for
``top_profile`` and 64.9 and 63.7 s for run 1 of ``top_sag``. Their tick
logs and ``sag.txt`` are byte-identical, and the run logs differ only in
the source line of the final ``$finish``.

Build rules
~~~~~~~~~~~

``dv/scripts/run_test`` builds every simulator with ``--binary --timing
--assert``, ``--x-assign unique``, ``--x-initial unique`` and Verilator's
``-O3``. Warnings stop the build, so a failing elaboration check (``$fatal``
or ``$error`` in a generate block) fails its test. ``-Wno-lint`` and
``-Wno-style`` leave those checks to ``make lint``, and ``ZERODLY`` is waived
because the sdm testbench computes its delays at run time, where Verilator
then schedules a zero delay as that testbench needs. The C++ level follows
the length of the runs:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Simulator
     - C++ compile
   * - Whole-chip testbench (a file list that includes
       ``dv/tb/imb_tb_top.f``)
     - ``-O2`` with link-time and profile-guided optimization. The
       simulator is built once instrumented, runs ``+seed=1 +case=dclink
       +ticks=30`` (48 ticks, about two CPU-seconds), and is built again
       from the branch profile of that run, linked with ``BUILD_JOBS``
       jobs. Link-time optimization inlines the assertion control query of
       the Verilator runtime, which every assertion and cover point asks
       twice in every clock and which took 13 % of the CPU samples of a run
       built for coverage without it (``perf`` on the simulator of
       ``make COV=1 test-top_dclink``, ``+ticks=30``). The training run need not pass,
       because a missing profile only leaves that code as gcc lays it out
       without one.
   * - A test whose runs took less than 10 CPU-seconds in all in
       ``dv/tests/run_times.txt``
     - ``-O0``. Some unit testbenches expand into one function of several
       megabytes (16 MB of C++ for the cc unit test) that takes gcc minutes
       at ``-O1`` and runs for seconds.
   * - Every other simulator
     - ``-O1``, because its runs are short and its build costs more than the
       time that ``-O2`` saves

A mutant is built with the rule of its test.

Built alone without ccache, with two compile jobs on the shared machine, the
whole-chip simulator of ``make test-top_profile`` took 286.1 CPU-seconds. An
instrumented build without link-time optimization was tried and took more
(311.5 CPU-seconds for the whole build), so both builds keep it.

Jobs and CPU time
~~~~~~~~~~~~~~~~~

``make test`` runs every line of every ``runs`` file as a job of its own
under the job limit of make (``JOBS``, the number of cores by default), after
the one simulator build that the tests with the same file list share. The
whole-chip simulator is on the critical path, so the build with the largest
expected run time gets ``BUILD_JOBS`` compile jobs (by default ``JOBS`` when
it is given on the command line, else all cores) and every other build gets
one. Every build goes through ccache when it is
installed (``.ci/run`` installs it), with one cache per build folder
(``build/ccache``, or ``CCACHE_DIR``), so the runtime library is compiled
once per set of flags and a mutant recompiles only the few generated files
that its change touches. The jobs start in the order of their CPU time in
the last ``make test`` of the build folder (``build/run_times.txt``), or else
in the order of ``dv/tests/run_times.txt``, the longest first, so that the
wall time is not set by a long run that starts late. A run that neither list
knows starts first. A test is judged once all its runs have ended, and a run
that did not take place fails its test.

Every run is limited to 2,400 CPU-seconds (``RUN_CPU_LIMIT``), which does
not depend on the load of the machine, and to one hour of wall time
(``RUN_TIMEOUT``) in case it stops using the CPU. The limit is a guard
against a hung simulator. It is set well above the longest run of
``dv/tests/run_times.txt`` (``top_droop``, 1,535 CPU-seconds built for
coverage in a run of its own with ``make COV=1 test-top_droop``, before the
link-time optimization), and the cycle watchdog of each case ends a run that
goes wrong long before it.

The summary of ``make test`` adds up the CPU time of every run, build and
check. The wall time on a machine with N cores is then at least the CPU time
divided by N, and at least the longest run.

When ``COV_FLAGS`` is set (for example ``--coverage-line --coverage-user``),
its flags are added to the Verilator build and to the key of the simulator
cache, and every run writes its coverage data to ``coverage.dat`` in its own
run folder. The whole-chip simulator built for coverage runs 1.27
times the instructions of the plain build (table above), with the same tick
log.

The model comparison must match every logged tick of a top-level run,
including the logs that start at a reset. The runs start from random register contents.
Assertions are switched off with ``$assertoff`` until the reset pin has been
low for four clocks, because every flop holds a random value until the
synchronized reset arrives two clocks after the pin. The gate monitor ignores
the gates until the first reset has reached them, and the logger drops the
records of a tick that began before its log was opened.

Known issues
~~~~~~~~~~~~

A test that fails stays in the suite and has one line in
``dv/known_issues.txt``: the name of the test, the checks that may miss in
square brackets, and the reason. The summary of ``make test`` prints KNOWN
for a listed test that fails only when all of the following hold:

* Every run of the test ended with its pass line, so the gate monitor, the
  assertions and every check of the testbench passed.
* The check of the test wrote its verdict completely.
* The verdict names at least one missed check, every missed check is one of
  the entry, and it has no failure without a name.

Any other outcome of a listed test is printed as FAIL with the reason and
fails ``make test``, in the same way as a failure of a test that is not
listed. A listed test that passes is printed as PASS with its entry.

The verdict is ``verdict.txt`` beside ``check.log``. It has a line
``missed NAME`` for each named check that missed, a line ``unnamed TEXT``
for each failure without a name, and a last line ``end N`` with the number
of lines above it. The check writes it only when it ends normally, so a
crash or an exception leaves no verdict, and ``run_test`` deletes the
verdict of the last check before it starts the next one.

.. list-table::
   :header-rows: 1

   * - Tests
     - Named checks
     - Failures without a name
   * - Top-level tests judged by ``ride_check.py`` and ``cut_check.py``
     - Each required figure, by the name that ``check.log`` prints, from
       ``ride.txt`` or from the check of the test
     - A missing figure or record, an unparsed line, a register value of
       ``doc/`` that differs from the package, a failed model comparison
   * - ``model_ride``
     - ``CASE:LABEL`` for each label of a required case that was not met,
       with the label in lower case, its signs spelled out (``prime``,
       ``plus``, ``percent``) and any other run of characters as one
       underscore
     - None. A case that stops with an exception leaves no verdict.
   * - ``model_loop``
     - ``overshoot`` and ``linear_range`` (the step reached the vector
       limit)
     - None

Model replay
~~~~~~~~~~~~

The checks of the top-level tests replay every logged tick through the
integer model. The model keeps a plan of the tick for each set of active
units (``dv/model/imb_model/tickplan.py``) and visits only the clocks in
which something can happen: the operand and write-back clocks of the MAC
steps of each engine, the CORDIC request and result clocks, and the clocks
in which the side logic of a unit acts. The engine runs the MAC steps from
tuples of their fields, in integer arithmetic and in its exact twin. The
clocks of the side logic are listed in ``tickplan.side_clocks``. A clock too
many there costs time only, but a clock left out changes the replay, so a
side that starts to act in a new clock must be added to that list.

To check the plan, set ``IMB_MODEL_DENSE=1``, which visits every clock of
every unit. A mismatch also replays its ticks that way by itself, and the
message says when that replay matches, which points at a missing side clock
rather than at the RTL.

The replay gives exactly the same outputs as the clock-by-clock loop. The
registers, flags, shadow words, outer exports and supervisor state of every
tick, of the model and of its exact twin, were compared with those of the
clock-by-clock model on the logs of ``make test-top_profile``,
``make test-ctrl_random`` (three runs), ``make test-top_dclink``,
``make test-top_reset`` (44 logs), ``make test-top_osr``,
``make test-top_watchdog`` and ``make test-top_commit_trip``, and on a
3,623-tick log of ``make test-top_cut_hold``. The check logs of the first
four tests were the same as well.

.. list-table:: Replay cost, clock by clock and with the tick plan
   :header-rows: 1
   :widths: 52 16 16 16

   * - Figure
     - Clock by clock
     - Tick plan
     - Ratio
   * - Instructions a tick, integer model (callgrind, ``top_profile`` log,
       ticks 21 to 170, less the reading of the log and the start of Python)
     - 16.6 M
     - 7.7 M
     - 2.2
   * - Instructions a tick, exact twin (same log and ticks)
     - 16.9 M
     - 6.5 M
     - 2.6
   * - CPU time of the check of ``make test-top_profile`` (1,453 ticks)
     - 5.2 s
     - 2.9 s
     - 1.8
   * - CPU time of the check of ``make test-ctrl_random`` (three logs of
       1,500 ticks, integer model, exact twin and real-number checks)
     - 30.0 s
     - 16.2 s
     - 1.9
   * - CPU time of the check of ``make test-top_reset`` (44 logs, 654 ticks)
     - 5.1 s
     - 1.8 s
     - 2.8

The check times are the least of three runs (two for ``top_reset``) of each
check script, old and new in turn, on the shared machine (load average about
30 on 8 cores), so they are high in absolute terms. The instruction counts
do not depend on the load. The check of ``top_reset`` gains most, because
the comparison now builds the model once and resets it for each log, and
building it (reading the schedule tables out of the documents) took about
half of that check.

Not covered yet
---------------

* Rows 2 and 11 of the design review are covered by the unit tests of
  imb_pwm and imb_eng, and row 10 by the ``make test`` wall time.
* Carrier sync is run with a testbench master and with two chips in one
  clock domain, so the clock of uncertainty that board delay and the
  synchronizer can add in hardware is not exercised.
* The interlock source of imb_prot cannot be reached from the pins.
* The three random runs of 1,500 ticks run in the control-datapath harness
  (``ctrl_random``), not in this testbench.
* The sag matrix is not compared with the model.

Coverage
--------

Verilator counts code coverage and cover points in the simulations of
``make test``. With ``COV=1`` every simulator is built with
``--coverage-line``, ``--coverage-user`` and the files listed in
``dv/coverage/imb_cov.f``, and every run writes ``coverage.dat`` into its run
folder. The coverage build has its own simulator cache key, so it never
reuses a plain build. ``make coverage`` then merges the data of every run of
every simulation test, unit and top level, with ``verilator_coverage`` and
checks the result:

.. code-block:: sh

   make COV=1 test
   make coverage

Only the files under ``rtl/`` are counted. ``dv/coverage/imb_cov.vlt`` turns
coverage off in ``dv/tb`` and ``dv/tests``, and the report leaves out the
cover modules themselves. Counts are summed over the instances of a module
and over the runs, so a line of imb_eng is hit when any of the four engines
executed it in any test. The Python-only tests (a ``test.py`` without
``files.f``) simulate no RTL and add nothing.

.. list-table:: Figures
   :header-rows: 1
   :widths: 14 56 30

   * - Figure
     - Counted points
     - Hit when
   * - Lines
     - Every source line that Verilator's ``line`` points list, that is the
       statements of every block and of every decision arm
     - every point on the line counted at least once
   * - Branches
     - Every arm of a decision: the then and the else arm of each ``if``
       (Verilator's ``branch`` points give the empty else of an ``if``
       without one), each ``case`` item including ``default``, and both
       arms of each ``?:``
     - the arm counted at least once

Expression coverage (``--coverage-expr``) and toggle coverage are not
measured. A failing run still counts, because the coverage build replaces
Verilator's ``vl_stop`` (``imb_cov_stop.cpp``, built with ``VL_USER_STOP``)
so that ``$fatal`` and a failed assertion write ``coverage.dat`` before the
run ends. A run that times out or crashes leaves no data.

``make coverage`` fails when:

* a run listed in the ``runs`` file of a simulation test has no
  ``coverage.dat``, its data is older than its simulator build, or the
  simulator was built without coverage,
* a line of the merged data cannot be parsed or names a point type other
  than line, branch or user,
* the line or the branch figure is under 90 %,
* a cover point has a count of zero and is not excluded,
* an exclusion matches no point, or its text is found on more than one line
  of its file.

The report is printed and written to ``build/coverage/report.txt``, with a
line and a branch figure for each file and the count of every cover point.
``build/coverage/uncovered.txt`` lists the missed lines and arms, and
``build/coverage/annotated`` holds the sources annotated by
``verilator_coverage``.

A simulator built for coverage runs only a little slower than a plain one
(Speed above), so CI runs the suite once, built for coverage, with ``make lint elab test coverage formal mutants``. When
``coverage`` is one of the goals, ``COV`` defaults to 1 and ``test`` builds
its simulators for coverage. ``make test`` alone builds them plain, and
``COV=0`` turns coverage off in any command. A run built for coverage can
take longer than ``RUN_TIMEOUT`` on a loaded machine, and a run that times
out leaves no data.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclusions.txt`` and carries its
reason after `` | ``. An exclusion removes the line and branch points that it
matches from both figures, and it must match at least one point.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Form
     - Matches
   * - ``code FILE TEXT``
     - The points of the one line of the file that contains the text, so the
       exclusion follows the line when the file is edited
   * - ``function FILE NAME``
     - The points from the ``function`` line of that name to its
       ``endfunction``
   * - ``construct KEYWORD``
     - The points of every block that begins with the keyword, in every file
   * - ``cover MODULE.NAME``
     - A cover point that may stay at zero

Two groups are excluded now. The functions that only compute a localparam
(the schedule tables and their checks) are evaluated by Verilator during
elaboration, so no run can count them. Verilator also gives each named
``property`` declaration a line point that never counts, because only the
assertion that names the property is executed.

Cover points
~~~~~~~~~~~~

The cover points are cover statements whose names begin with ``c_``. The
report picks up every one of them in ``rtl/`` and in ``dv/coverage/``,
including those that a module declares in its own
assertion section (``c_lost`` and ``c_backlog`` of imb_sdm, the ``c_lim_``
points of the vector limit of imb_mod), and a declared cover point that no
run reached shows with a count of zero. Verilator's ``get_coverage()``
returns 0, so the counts come from the coverage data only. The points of the
test plan are bound into the units from ``dv/coverage/imb_cov_bind.sv``, so
no RTL file carries them. A count is the number of clocks in which the event
held, summed over the runs.

Each module under ``dv/coverage`` counts its points with immediate covers of
sampled values in one clocked block, and the reset of the unit takes the
place of ``disable iff``. Verilator evaluates a concurrent cover directive
in every clock with two calls into its assertion control, placed among the
clocked code of the design, and with the 65 bound points this was the main
cost of a whole-chip run built for coverage. The names, the counts and the
report are the same as with ``cover property``.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Event
   * - ``c_sup_normal_to_sag``, ``c_sup_sag_to_recovery``,
       ``c_sup_recovery_to_normal``, ``c_sup_recovery_to_sag``,
       ``c_sup_trip_to_normal``
     - The supervisor takes that step at its evaluation clock
       (imb_outer_sup).
   * - ``c_sup_to_trip``
     - The supervisor enters TRIP from any other state.
   * - ``c_first_interlock``, ``c_first_desat``, ``c_first_oc``,
       ``c_first_dc_ov``, ``c_first_trip_in``, ``c_first_sd_clk``,
       ``c_first_stuck``, ``c_first_sat``, ``c_first_dc_uv``,
       ``c_first_overrun``, ``c_first_watchdog``, ``c_first_los``,
       ``c_first_supervisor``, ``c_first_host``
     - imb_prot records that source as the first fault.
   * - ``c_clear_refused``
     - A host clear meets an active measured or external source.
   * - ``c_clear_and_event``, ``c_clear_and_host_trip``
     - An accepted clear meets a fault event, or a clear and a host trip
       come in one ``GLB_CTRL`` write.
   * - ``c_clear_pass_level``
     - A clear is accepted while the interlock error or the trip input is
       active.
   * - ``c_osr_min``, ``c_osr_max``, ``c_osr_between``
     - A frame is decimated at OSR 32, at OSR 256, or between them.
   * - ``c_osr_change``
     - A frame has another OSR than the frame before it, with no reset
       between them.
   * - ``c_rec_idle``, ``c_rec_armed``, ``c_rec_triggered``,
       ``c_rec_done``
     - The recorder is in that state.
   * - ``c_rec_start``, ``c_rec_restart``
     - A start arms the recorder from IDLE, or from DONE.
   * - ``c_rec_trigger``, ``c_rec_last``, ``c_rec_disarm``
     - The trigger record is written, the last record is written, or
       ``ARM`` is cleared while recording.
   * - ``c_rec_trig_fault``, ``c_rec_trig_supervisor``,
       ``c_rec_trig_host``
     - An armed recorder sees a trigger of that kind.
   * - ``c_rec_trig_on_write``
     - A trigger comes in a record write clock.
   * - ``c_rec_trig_early``, ``c_rec_trig_wrapped``
     - The trigger record is written before ``PRE`` records exist, or after
       the ring wrapped.
   * - ``c_rec_trig_disarm``
     - ``ARM`` is 0 in a record clock that holds a trigger.
   * - ``c_rec_start_busy``, ``c_rec_trigger_idle``
     - A start while recording, or a host trigger while IDLE.
   * - ``c_apb_bank_locked``
     - A write to a pending bank is refused because a commit is pending.
   * - ``c_apb_bank_locked_apex``
     - Such a refused write has its access clock on the apex that applies
       the commit.
   * - ``c_apb_commit_merged``, ``c_apb_commit_merged_apex``
     - A commit request while one is pending, or in its apex clock.
   * - ``c_apb_norm_write_apex``
     - The norm word (OSR) is written in an apex clock.
   * - ``c_apb_status_event_clear``
     - An event and a write of 1 meet on a set ``GLB_STATUS`` bit.
   * - ``c_apb_status_read_event``
     - A new ``GLB_STATUS`` event comes in the access clock of its read.
   * - ``c_apb_rec_read_wait``
     - A recorder data read waits for a record write.
   * - ``c_apb_lat_limit_clamp``
     - A latency limit above 480 is written and stored as 480.
   * - ``c_apb_reset_in_access``
     - The reset starts while a transfer is in its access phase.
   * - ``c_bank_ofs_host_word``, ``c_bank_ofs_copy``
     - An auto-offset result meets a host write to the same word, or the
       apex copy of a pending commit.
   * - ``c_shadow_wr_apex``, ``c_shadow_wr_before_apex``,
       ``c_shadow_two_writes``
     - A shadow write in the apex clock, in the clock before it, or a
       second one in the same tick.
   * - ``c_clear_forbidden``
     - A host clear meets a new forbidden gate request (imb_pwm).
   * - ``c_commit_trip_tick``
     - A commit request and a trip come in one tick, in either order.
   * - ``c_gain_update_trip_tick``
     - A trip comes in the tick whose apex loaded a committed bank.
   * - ``c_commit_tripped``
     - A pending commit is applied while the stage is tripped.
   * - ``c_ctrl_anchor_limit``
     - The vector limit of imb_mod moved the positive request towards the
       anchor in the last tick: ``dv_d_cur`` or ``dv_q_cur`` non-zero with
       ``backstop_cur`` clear, at the done of imb_cc.
   * - ``c_ctrl_anchor_outside``
     - The anchor of imb_cc lies outside a non-zero VLIM+ of the same tick
       (``anchor_d``, ``anchor_q`` and ``vlim_pos``), at the done of imb_mod.
   * - ``c_ctrl_cut_impedance``
     - A cut of either axis with ``r_g`` or ``x_g`` non-zero.
   * - ``c_ctrl_impedance_alone``, ``c_ctrl_impedance_alone_cut``
     - The cc bank of a frame differs from that of the frame before in
       ``r_g`` or ``x_g`` only, and the same while the cut of the last tick
       acted.
   * - ``c_ctrl_clamp_skip``
     - Iq+ or ``|I-|`` of the references that an outer tick wrote, or
       ``IMAX`` of its bank, differs from that of the outer tick before by
       more than ``REF_STEP``, so imb_outer skips its DC-link clamp.
   * - ``c_ctrl_clamp_next``
     - The outer tick after such a tick, with no step of its own above
       ``REF_STEP``, so imb_outer clamps again.

The ``c_ctrl_`` points are bound to the ports of imb_ctrl
(``dv/coverage/imb_cov_ctrl.sv``), so they count in the control datapath
harness as well as in the whole chip. imb_outer does not export whether it
skipped or applied its clamp, so the two clamp points count the outer ticks
in which the rule of doc/outer.rst asks for the skip and for the clamp after
it, from the references at the apex after the tick and from the bank.

Every collision row of doc/interface.rst has a cover point except the CORDIC
requests of imb_sync and imb_mod, which never meet and are checked by an
assertion instead.
