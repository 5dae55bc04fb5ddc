Sequencer
=========

imb_seq follows every control tick. It counts apexes, checks that each
engine unit finishes in exactly its fixed clock, measures the clocks from the
frame strobe F to the shadow load, and passes the compare set from imb_mod to
imb_pwm only when the tick met its latency limit. A tick that did not is an
overrun: its compare set is dropped, and the sequencer raises a fault that
stays set until the host clears it. A watchdog raises the same fault when
frames or apexes stop.

The frame strobe is not generated here. imb_top feeds F from imb_sdm to
imb_ctrl and to imb_seq alike.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 6 14 60

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous reset, active low.
   * - ``i_cfg``
     - in
     - ``seq_cfg_t``
     - Latency limit and watchdog timeouts.
   * - ``i_apex``
     - in
     - logic
     - Carrier apex, one clock.
   * - ``i_frame_valid``
     - in
     - logic
     - Frame strobe F, one clock.
   * - ``i_sync_done``, ``i_cc_done``, ``i_mod_done``
     - in
     - logic
     - Engine completion of each unit, one clock.
   * - ``i_shadow_req``, ``i_shadow``
     - in
     - logic, ``shadow_t``
     - Compare set from imb_mod, one clock.
   * - ``o_shadow_wr``, ``o_shadow``
     - out
     - logic, ``shadow_t``
     - Compare set to imb_pwm, one clock.
   * - ``o_tick``
     - out
     - logic [31:0]
     - Apex count.
   * - ``o_outer_phase``
     - out
     - logic [1:0]
     - ``o_tick`` mod 4.
   * - ``i_clear``
     - in
     - logic
     - Host fault clear, one clock.
   * - ``o_overrun_evt``, ``o_watchdog_evt``
     - out
     - logic
     - One clock per detection.
   * - ``o_fault``
     - out
     - logic
     - Overrun or watchdog latched, held until ``i_clear``.
   * - ``o_stat``
     - out
     - ``seq_stat_t``
     - Status words of the sequencer region.

Tick count
----------

``o_tick`` counts the clocks in which ``i_apex`` is high and wraps at 2^32.
It changes in the clock after the apex, and ``o_outer_phase`` is its two low
bits. Both are 0 after reset, so the first tick after reset is phase 1.

Clock numbering
---------------

Clocks of a tick are counted from F. The clock in which ``i_frame_valid`` is
high is clock 0 of the new tick and is still the last clock of the previous
tick: every check below that runs in it belongs to the previous tick. The new
tick opens in clock 1. The first F after reset opens the first tick, and
until then no tick is open.

Shadow load and latency
-----------------------

The first ``i_shadow_req`` of an open tick, in clock r, is its request. If the
tick has not overrun, ``o_shadow_wr`` is high in clock r + 1 with
``o_shadow`` holding the ``i_shadow`` of clock r. ``o_shadow`` changes only in
clock r + 1 and is valid while ``o_shadow_wr`` is high.

imb_pwm moves the shadow set to the active set at every apex, and a shadow
write in the apex clock itself lands in the following tick. The load must
therefore come before the next apex. An apex in any clock from F to r + 1 is
an overrun, and ``o_shadow_wr`` is held low in an apex clock, so a compare set
is never applied one tick late.

The latency of the tick is r + 1, the clock of ``o_shadow_wr`` counted from F.
It is recorded in ``LAT_LAST`` from clock r + 1, also when the load is
suppressed, and ``LAT_MAX`` keeps the largest value since reset or the last
clear. Both are 16 bits and saturate.

A load needs r + 1 <= ``LAT_LIMIT``. ``LAT_LIMIT`` is read in every clock, so
a new value applies to the open tick at once.

Half period and OSR
-------------------

The frame strobe comes 6R + 16 clocks after the apex that centres its window
(doc/sdm.rst), and the next apex comes T_HALF clocks after that apex. A load
of latency L therefore reaches imb_pwm before the next apex when

  T_HALF >= 6R + 17 + L

To keep every load that meets the latency limit, you must set
T_HALF >= 6R + 17 + ``LAT_LIMIT``, which is 6R + 497 at the reset limit of
480. The present schedules load at L = 398 (``make test-ctrl_random``), so
they need T_HALF >= 6R + 415. At the default T_HALF of 5,000 every OSR from
32 to 256 meets both bounds. At T_HALF 512 neither the reset limit nor the
present schedules allow any OSR, so every tick there is a late overrun, and
at T_HALF 640 the present schedules allow OSR 35 or less. The decimator rule
T_HALF >= 6 (R_k + R_k+1) + 56 of doc/sdm.rst applies as well. A window
whose OSR breaks the bound is reported as a late overrun. The ``osr_short``
case of ``make test-top_osr`` runs T_HALF 640 at OSR 32 and sets OSR 42 for
one window, which the decimator rule allows (6 (32 + 42) + 56 = 500). That
tick is a late overrun, and the stage trips with its gates low.

Completion checks
-----------------

An engine raises done three clocks after its last step is read, so unit U
must raise done in exactly clock ``U_N_STEPS`` + 3 of the tick
(``SYNC_N_STEPS``, ``CC_N_STEPS``, ``MOD_N_STEPS`` from ``imb_sched_pkg``).
A done in any other clock, a done while no tick is open, and a missing done
in that clock are unit errors. Because each done is checked in its own clock,
a unit that is due before the request and has not reported has already made
the tick overrun when the request comes.

A unit that is due after the request is checked in its own clock as well.
With the present schedules imb_sync finishes after the request (its last
CORDIC slot returns after imb_mod has written the compare set), so a
request-time check of every unit would make every tick overrun. A unit error
found after the load still counts as an overrun of the tick, but the compare
set that was already passed on stays loaded.

Overrun
-------

An open tick overruns on any of these causes:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Cause
     - Condition
     - Latched in
   * - Late
     - No request by clock ``LAT_LIMIT`` - 1, detected in clock
       ``LAT_LIMIT``, the next F or an apex arrives before any request, an
       apex comes in the clock of F, or an apex comes in the clock of the
       load (r + 1). Reported once per tick.
     - ``CAUSE_LATE``
   * - Unit error
     - A done of that unit in a wrong clock, or missing in its clock.
     - ``CAUSE_SYNC``, ``CAUSE_CC``, ``CAUSE_MOD``
   * - Stray request
     - A second request in one tick, or a request while no tick is open.
       Neither is loaded.
     - ``CAUSE_MOD``

In the clock after each cause, ``o_overrun_evt`` is high and ``OVERRUN``,
``o_fault`` and the cause bit are set. The first cause of a tick also
increments ``OVERRUN_COUNT``, so a tick is counted once however many causes
it has. Once a tick has overrun, its request (or a later
one) is not loaded. ``o_shadow_wr`` stays low for that tick, so imb_pwm keeps
applying the previous compare set until the next load.

Watchdog
--------

The watchdog measures clocks from the last apex. With the apex in clock 0:

* A frame must arrive in one of clocks 1 to ``FRAME_TIMEOUT``. If none has,
  ``FRAME_LOST`` is raised in clock ``FRAME_TIMEOUT`` + 1. It is also raised
  in the clock of the next apex when no frame came since the last one, which
  covers a timeout longer than the tick. A frame in the apex clock itself
  counts for the previous apex.
* The next apex must arrive in one of clocks 1 to ``APEX_TIMEOUT``. If it
  has not, ``APEX_LOST`` is raised in clock ``APEX_TIMEOUT`` + 1.

Each check reports once and is armed again by the next apex. A timeout of 0
disables its check. The apex check starts with the first apex after reset.
The frame check starts with the second, because imb_sdm may drop the window
that reset cut short.

In the clock after a detection, ``o_watchdog_evt`` is high and ``WATCHDOG``,
``o_fault`` and the cause bit are set. A watchdog event does not count as an
overrun.

Fault and clear
---------------

``o_fault`` is ``OVERRUN`` or ``WATCHDOG``. imb_top leaves it unconnected,
because imb_prot latches the overrun and watchdog events as fault sources
(doc/prot.rst). ``i_clear`` clears
``OVERRUN``, ``WATCHDOG``, the six cause bits and ``LAT_MAX`` at the end of
its clock. ``OVERRUN_COUNT``, ``LAT_LAST`` and ``TICK`` are cleared by reset
only.

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events in the same clock
     - Outcome
   * - ``i_clear`` and a new overrun or watchdog cause
     - The fault, the cause and the event are kept.
   * - ``i_clear`` and the request
     - ``LAT_MAX`` restarts at the latency of that request.
   * - F and a request
     - The request belongs to the tick that F closes.
   * - F and a done
     - The done is checked against the tick that F closes.
   * - F while the tick has no request
     - Late overrun of that tick. The new tick opens as usual.
   * - Apex and F
     - The frame satisfies the previous apex, and the new apex starts its
       own frame wait. The new tick is late, because its load cannot come
       before this apex.
   * - Apex and the request
     - Late overrun, the request is not loaded.
   * - Apex and ``o_shadow_wr``
     - Late overrun. ``o_shadow_wr`` is held low, so imb_pwm keeps the
       previous compare set.
   * - Request after a late overrun of its tick
     - Measured in ``LAT_LAST``, not loaded, not counted again.

Reset
-----

Reset clears every counter, latch and output, closes the open tick and
disarms the watchdog. A done or request that arrives after reset and before
the first F is a stray and causes an overrun, which cannot happen when the
engines are reset together with the sequencer.

Verification
------------

``make test-seq`` drives the ports directly, with ticks of 800 clocks, F 60
clocks after each apex and done pulses at the clocks that the present
schedules give. A clock-by-clock model of this page checks every output in
every clock.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Case
     - Content
   * - ``normal``
     - 40 ticks with the request at random clocks below the limit, latency
       of each tick.
   * - ``limit``
     - A load exactly at the limit, an overrun one clock past it, overruns
       provoked by a limit lowered to 100, then recovery and clear.
   * - ``units``
     - Each unit's done one clock early, one clock late and missing, a second
       done, a missing and a duplicate request, a request before any frame.
   * - ``watchdog``
     - Frames stop (timeout and next-apex detection), apexes stop, and both
       checks disabled.
   * - ``clear``
     - A clear in the clock of a new overrun and in the clock of a request.
   * - ``reset``
     - Resets of one to five clocks at random points of a tick, and the first
       partial tick after reset.
   * - ``apex``
     - An apex 100 clocks and one clock before the request, in the request
       clock, in the load clock and in the clock of F (each a late overrun
       without a load), and one clock after the load (no overrun).
   * - ``random``
     - 600 ticks with random unit errors, missing frames, short ticks, limit
       changes and clears (two seeds).

The testbench also binds a port-level checker (``dv/tests/seq/seq_check.sv``)
that follows each tick from the ports alone and holds two properties as
concurrent assertions in every run:

* ``o_shadow_wr`` is high only in the clock after the first request of an
  open tick, when that tick has not failed up to and including the request
  clock, and never in an apex clock.
* The first failure of a tick raises ``o_overrun_evt`` in the next clock.

A tick fails when a unit raises done outside its clock or misses it, when
the latency limit passes without a request, or when an apex or the next F
comes before the load. A unit that is due after the request (imb_sync and
imb_mod with the present schedules) raises the event in its own clock but
does not take back a load that was already made.

Formal proof
------------

``make formal`` runs ``formal/seq/seq_overrun.sby``, which proves the same two
properties, written as one-expression assertions, on imb_seq with every
input free (configuration included) after a reset. The engine is abc pdr,
so the proof is unbounded. With the sequencer of the previous release, which
did not check the apex, the proof fails at step 4.

The harness ``formal/seq/imb_seq_fv.sv`` also asserts a lemma,
``f_same_age``: from the second clock on, the tick age of imb_seq equals
that of the checker. It is an assertion and not an assumption, so it is
proved together with the two properties and constrains nothing. It is a
help for the proof and not a property of this page, so it has no twin in
simulation. Without it, pdr learns one frame per clock up to the latest done
clock (F+417 with the present schedules). That took 26 CPU-minutes (39.6
minutes of wall time) for the ``seq_overrun`` step of ``make formal``, run
alone with sby on a machine shared with other jobs. With the lemma, that step
takes 1.4 CPU-seconds there, and all seven proofs of ``make formal`` take 88
CPU-seconds. The lemma does not
hide an error of the done clocks: with the done clock of imb_cc moved by
one in a copy of imb_seq, the proof fails at step 183 in 6 s.
