PWM and gate stage
==================

imb_pwm turns the compare set of each control tick into the twelve gate
signals of the three NPC legs. An up-down carrier runs from 0 to T_HALF and
back, and both turning points are apexes. At every apex the shadow compare
set is copied to the active set, so the duty is updated twice per carrier
period. Each phase compares the carrier with its own compare value and asks
for P, O or N. A per-leg sequencer walks the leg towards that state one
switch at a time, inserting the dead time and keeping the NPC switching
order. A final interlock in front of the output flops checks every clock, so
no forbidden combination can reach the pins whatever the logic before it
does. The trip, the gate enable and the reset all turn the legs off in the
same order.

In this page a clock is one period of ``i_clk`` (12.5 ns). "Clock t" is the
cycle between two rising edges, and a register written in clock t shows its
new value in clock t+1. Gate nibble p of ``o_gate`` is {S1, S2, S3, S4} of
phase p, so P = 1100, O = 0110 and N = 0011. S1 and S4 are the outer
switches, S2 and S3 the inner ones. S1 pairs with S3 and S2 with S4 as
complements.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 14 62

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
     - ``pwm_cfg_t``
     - Half period, dead time, minimum pulse and sync settings, as listed
       in the PWM register table.
   * - ``i_gate_en``
     - in
     - logic
     - Level. Low turns every leg off in the normal order.
   * - ``i_trip``
     - in
     - logic
     - Level from the protection. High stops the gate stage.
   * - ``i_clear``
     - in
     - logic
     - Host clear, one clock. Clears the sticky interlock error.
   * - ``i_shadow_wr``, ``i_shadow``
     - in
     - logic, ``shadow_t``
     - Writes the whole shadow compare set in one clock.
   * - ``i_sync_s``
     - in
     - logic
     - Carrier sync from another stage, already synchronized.
   * - ``o_sync``
     - out
     - logic
     - High in the clock of every valley apex.
   * - ``o_gate[11:0]``
     - out
     - logic
     - Gate signals, straight from flops.
   * - ``o_apex``
     - out
     - logic
     - High in the first clock of every half period. The active set is
       loaded from the shadow set in this clock.
   * - ``o_apex_peak``
     - out
     - logic
     - High with ``o_apex`` when the apex is the peak.
   * - ``o_to_apex``
     - out
     - ``cnt_t``
     - Clocks from this clock to the next apex (1 in the clock before it).
   * - ``o_carrier``
     - out
     - ``cnt_t``
     - Carrier value.
   * - ``o_t_half``
     - out
     - ``cnt_t``
     - T_HALF of the current half period, without the sync correction.
   * - ``o_gates_off``
     - out
     - logic
     - High exactly when all twelve gates are low.
   * - ``o_interlock``
     - out
     - logic
     - Sticky interlock error.
   * - ``o_stat``
     - out
     - ``pwm_stat_t``
     - Status words.

Carrier
-------

Every half period has a length L, fixed two clocks before the apex that
starts it. In the clock with ``o_to_apex`` = 2 the unit samples the T_HALF
field (values below 512 are taken as 512) and the sync correction c
(0 in a period that starts in master mode, see Carrier sync below), and
sets L = T_HALF + c. The
apex follows two clocks later.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Quantity
     - Rising half (starts at a valley)
     - Falling half (starts at a peak)
   * - ``o_carrier`` in clock i of the half (i = 0 at the apex)
     - i, so 0 .. L-1
     - L - i, so L .. 1
   * - ``o_to_apex``
     - L - i
     - L - i
   * - ``o_sync``
     - 1 in the apex clock
     - 0

The peak value therefore equals the length of the falling half. Without sync
corrections the carrier is the usual triangle 0 .. T_HALF .. 0 with a period
of 2 T_HALF clocks. A correction moves the turning value of the next peak,
and ``o_carrier`` can step by more than one count there.

The valid range of T_HALF is 512 to 32,767. At chip level T_HALF must also
meet the decimator rule of doc/sdm.rst (Frame strobe), which 3,200
meets for every OSR pair. After the internal reset the unit
starts in the last two clocks of a falling half, so the first apex is a
valley two clocks after the release.

Compare sets
------------

The shadow set (``shadow_t``) holds a 16-bit compare ``cmp`` and a level bit
``upper`` per phase. A write with ``i_shadow_wr`` replaces all three phases in
one clock. In the apex clock the shadow set, as it stood at the start of that
clock, is copied to the active set in one clock. The outcome of a collision
follows from this:

* A write in the clock before the apex is used from this apex.
* A write in the apex clock lands in the shadow set and is used from the
  next apex.
* Two writes in one tick leave the later one.

Shadow writes are ignored while the unit is in reset or in its internal
reset. The reset value of both sets is zero, so every leg asks for O.

Modulation
----------

For each phase the unit compares the carrier with the active compare. A leg
is active while the carrier is below ``cmp``. An active leg asks for P when
``upper`` is 1 and for N otherwise, and an inactive leg asks for O. A compare
of 0 never activates the leg, and a compare above the peak keeps it active
for the whole half.

Minimum pulse
~~~~~~~~~~~~~

The unit decides in each apex clock, from the compare being copied, how the
coming half period will look. With L the length of the half and MIN the
``min_pulse`` field in the apex clock, let

* b = ``cmp`` in a rising half, and ``cmp`` - 1 (0 for ``cmp`` = 0) in a
  falling half,
* a = min(b, L), the clocks in which the leg would be active,
* o = L - a, the clocks in which it would be in O.

If 0 < a < MIN, the active part is dropped and the leg asks for O for the
whole half. Otherwise, if 0 < o < MIN, the O part is dropped and the leg is
active for the whole half. Otherwise the compare is applied as it is. MIN = 0
turns the elimination off. Because each half keeps either nothing or at
least MIN clocks of each state, every P or N request and every O gap between
two such requests lasts at least MIN clocks, unless a reset cuts it. This
holds while MIN is no longer than the half periods involved. With a larger
MIN every half is O.

Request timing
~~~~~~~~~~~~~~

The request for the carrier value of clock t is registered in clock t+2, so
the request lags the carrier, and ``o_apex``, by two clocks. The sequencer
reads the request in that clock, and the gates can change in clock t+3.

Leg sequencer
-------------

Each leg holds one of six states: 0000, 0100, 0010, 0110 (O), 1100 (P) and
0011 (N). Its target is the request while the unit runs, and 0000 while
``i_gate_en`` is low, a trip is in force or the interlock error is set. A
switch counts as settled when it has been low for at least the dead time DT,
counting the present clock, so its complement may rise in the next clock.
The present state is the state on the pins.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - State
     - Target
     - Next state
   * - 1100
     - not P
     - 0100 at once (S1 off)
   * - 0011
     - not N
     - 0010 at once (S4 off)
   * - 0110
     - P
     - 0100 once S4 is settled (S3 off)
   * - 0110
     - N
     - 0010 once S1 is settled (S2 off)
   * - 0110
     - off
     - S2 off if S1 is settled, S3 off if S4 is settled, in the same clock
   * - 0100
     - P
     - 1100 once S3 is settled (S1 on)
   * - 0100
     - O or N
     - 0110 once S1 is settled (S3 on)
   * - 0100
     - off
     - 0000 once S1 is settled (S2 off)
   * - 0010
     - N
     - 0011 once S2 is settled (S4 on)
   * - 0010
     - O or P
     - 0110 once S4 is settled (S2 on)
   * - 0010
     - off
     - 0000 once S4 is settled (S3 off)
   * - 0000
     - P
     - 0100 once S4 is settled (S2 on)
   * - 0000
     - N
     - 0010 once S1 is settled (S3 on)
   * - 0000
     - O
     - S2 on if S4 is settled, S3 on if S1 is settled, in the same clock

A leg that already holds its target stays. The table gives these rules:

* P and N are connected only through O.
* An outer switch turns on only while its inner switch is on, and an inner
  switch turns off only after its outer switch has been low for DT clocks.
* A switch turns on only after its complement has been low for DT clocks.

Going from P to N takes 2 DT + 1 clocks: S1 falls, S3 rises DT clocks later,
S2 falls one clock after that, and S4 rises DT clocks after S2 fell. At the
pins an outer switch therefore stays on for the request time less DT when it
comes from O, or less 2 DT + 1 when it comes from the other level.

Dead time
~~~~~~~~~

DT is the ``dead_time`` field, in clocks of 12.5 ns, with 0 taken as 1, so
the range is 1 to 255. A new value is taken in every apex clock and while the
unit is in reset, and it is used from the next clock. The sequencer keeps an
8-bit low-time counter per switch, cleared while the switch is high and
during reset. The dead time between a falling switch and its rising
complement is therefore never shorter than the DT in force in the clock
before the rise.

Interlock
---------

The interlock sits between the sequencer and the output flops. It compares
the wanted value of every leg with the present pins and calls it forbidden
when any of these holds:

* it is not one of the six states,
* a switch rises while its complement is high,
* an outer switch rises while its inner switch is low,
* an inner switch falls while its outer switch is high.

In a clock in which any leg is forbidden (a forced clock) the forbidden legs
take their present value with both outer bits cleared, and the other legs
take their wanted value with every rising bit masked, so no gate rises
anywhere. The sticky error ``o_interlock`` is set in the next clock and stops
the unit like a trip until a clear. A clear (``i_clear``) in the same clock
as a new forced clock leaves the error set. The sequencer never asks for a
forbidden value, so a forced clock means a fault upstream of the interlock.

Trip and gate enable
--------------------

``i_trip`` and ``i_gate_en`` are registered once. While the registered trip
or the interlock error is set, the wanted value of every leg loses its rising
bits and its outer bits in front of the interlock, and the sequencer targets
0000. This gives the following timing for ``i_trip`` first high in clock t:

* every outer gate is low in clock t+2, and no gate rises in clock t+2 or
  later while the trip lasts,
* each inner gate falls once its outer partner has been settled, at the
  latest in clock t+2+DT,
* ``o_gates_off`` is high from the clock in which the last gate is low.

The share of imb_pwm in the trip bound of the chip is two registers (the
trip register and the gate flop). The bound of 16 clocks from a fault
source to the pins must count the registers in front of ``i_trip`` too.

``i_gate_en`` low sends every leg to 0000 in the normal order. The outer
bits are not masked, which makes no difference because the sequencer takes
them down first. When ``i_gate_en`` rises again each leg leaves 0000 through
the table above.

Reset
-----

The outer gates clear at the first rising edge with ``i_rst_n`` low. The
inner gates keep their value and clear in one of two ways:

* if ``i_rst_n`` stays low for 255 clocks, they fall exactly 255 clocks after
  the outer gates,
* otherwise they fall 255 clocks after the first edge with ``i_rst_n`` high.

The unit stays in an internal reset from the first reset edge until the
second of these points (255 clocks after the reset ends), even when the
inner gates fell earlier. The release counter is cleared by the reset itself,
so a netlist that starts from unknown values leaves the internal reset with
every gate and every timer known. While the internal reset lasts no gate
rises, every sequencer timer is cleared, the carrier, the compare sets, the
trip and enable registers and the interlock error hold their reset values,
and shadow writes are ignored. The unit leaves the internal reset with every
gate low and every switch counting as low since that clock.

During the internal reset ``o_to_apex`` counts down to the first apex, and
it reads 258 while ``i_rst_n`` is low. ``o_apex`` can be high in the clock in
which ``i_rst_n`` is first low, but the reset overrides the copy.

Carrier sync
------------

A follower (``sync_follow`` = 1) steers its valleys onto those of a master
(``sync_follow`` = 0). The master ignores ``i_sync_s``. Both pulse ``o_sync``
at their own valleys, so stages can be chained. The unit expects the master
pulse to reach ``i_sync_s`` through the master's ``o_sync`` flop and the
two-flop synchronizer of the follower's top, and places its valley in the
clock of the master valley. Board delay and the synchronizer can add one
clock of uncertainty in hardware.

The unit keeps the clock of the last rising edge of ``i_sync_s`` (a clock in
which it is 1 after a clock in which it was 0). The edge is taken to mark a
master valley two clocks earlier. An edge in the clock of the computation
counts, and after the internal reset ``i_sync_s`` counts as having been 1,
so a level that is already high is no edge. In the clock with ``o_to_apex`` = 3 before
a valley, the unit computes the lag d, in clocks, from that master valley to
its own coming valley, and with T the T_HALF field of that clock (at least
512):

* if no edge was seen since reset, or d >= 3T, the wanted shift w is 0,
* if d <= T the unit is late and w = -d,
* otherwise w = 2T - d.

``SYNC_SEEN`` takes the outcome (0 in the first case, 1 otherwise) in the same
clock and keeps it until the next valley. The master always shows 0.

The shift is spread over the two half periods that follow. The rising half
takes c1 = w limited to [-M, M], with M the ``sync_limit`` field two clocks
before the valley, and the falling half takes c2 = (w - c1) limited to
[-M, M], with M sampled two clocks before the peak. The mode is taken with
the lag and holds for the whole period, so a follower that is made master
in the rising half still takes c2 in the falling half, and the apex that is
already planned does not move. A half period therefore
never changes by more than M clocks, and the carrier never jumps in time. The
next valley measures the lag again, so a follower with an initial lag e
locks within about ``|e| / 2M`` periods and then holds the same valley clock as
the master. M = 0 disables the correction. Master and follower must use the
same T_HALF.

Status
------

``o_stat`` shows the carrier value and direction, the sticky interlock error,
``o_gates_off``, the registered trip and gate enable, the internal reset, the
sync state, the gates and the length of the current half period. The PWM
register table gives the bits.

Assertions and formal proofs
----------------------------

The RTL carries concurrent assertions, checked in every simulation:

* every leg on the pins is one of the six states, and no step is forbidden,
* a forced clock raises no gate,
* the outer gates are low two clocks after ``i_trip`` and nothing rises, and
  an interlock error likewise lowers the outer gates,
* the outer gates clear at the first reset edge and nothing rises in reset,
* the active set changes only in the clock after an apex, and then equals
  the shadow set of the apex clock,
* ``o_to_apex`` = 1 is always followed by an apex.

Under ``FORMAL`` the same properties are written as one-expression
assertions. pwm_lock, pwm_mod and pwm_top run SymbiYosys with the abc pdr
engine, which gives unbounded proofs. pwm_reset is built with
``FORMAL_RESET_RUN`` in place of ``FORMAL`` and proves by k-induction with
smtbmc and yices at depth 4. The file paths in them are
relative to a folder two levels below the repository root, so run them from
build/pwm_formal with a work folder there, for example
``sby -f -d top ../../formal/pwm/pwm_top.sby``. Each proof takes a few
seconds.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - File
     - Top
     - Proven
   * - pwm_lock.sby
     - imb_pwm_lock
     - With the sequencer output left free: a forced clock never raises a
       gate, no forbidden state reaches the pins after a reset, a stop or
       reset clears the outer gates in one clock.
   * - pwm_mod.sby
     - imb_pwm_mod
     - Shadow atomicity: the active set changes only after an apex and then
       equals the shadow set of the apex clock.
   * - pwm_top.sby
     - imb_pwm
     - Trip bound: the outer gates are low and no gate rises two clocks after
       ``i_trip``, starting from a reset clock. The two properties above are
       proven again in place.
   * - pwm_reset.sby
     - imb_pwm_lock
     - From any state, every gate is low after 256 consecutive reset clocks.

Verification
------------

``make test-pwm`` runs two instances, a master and a follower whose
``i_sync_s`` comes from the master through imb_cdc_sync. Each instance has a
clock-by-clock model of this page that checks every output, the requests and
the active set in every clock, and a gate monitor that checks the pins
against the rules above: the six states, the switching order, P to N only
through O, the dead time in force, the inner turn-off after the dead time,
the reset order and timing, the trip bound and ``o_gates_off``. The monitor
also checks the minimum pulse on the requests. Every run starts from random
register contents.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Case
     - Stimulus
   * - random
     - Random compare streams with most writes in and around the apex clock,
       compares on the minimum-pulse boundaries, random trips, gate enable
       drops, host clears, configuration changes, and resets of 1, 2, 3,
       254, 255, 256, 1,000 and random clocks.
   * - trip
     - Frequent random trips. Reports the worst latency to outer gates low
       and to all gates low.
   * - reset
     - Resets of 1, 3, 254 and 1,000 clocks in each of the six leg states
       for every phase, with a shadow write in the first clock after each
       internal reset.
   * - shadow
     - Writes from three clocks before to three clocks after an apex, with a
       direct check of the write before and in the apex clock.
   * - sync
     - Follower released at a random phase. It must lock within
       ``|e| / 2M + 3`` periods, keep the master valley clock afterwards, and
       never change a half period by more than M.
   * - fault
     - Forbidden values forced into the sequencer output, each of which must
       be caught and followed by the turn-off order and a clear, and trips
       while the sequencer output is held stuck.

The last run of ``make test-pwm`` (11 runs, 6.5 million clocks of two
instances, 29 s of simulation on one core) passed with these measured figures:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Required
   * - Clocks from ``i_trip`` to every outer gate low
     - 2 (842 trips)
     - 4 or fewer
   * - Clocks from ``i_trip`` to every gate low
     - DT + 2
     - DT + 2
   * - Forbidden values caught by the interlock
     - 100 of 100
     - all
   * - Periods for a follower to lock
     - 10 to 12
     - within ``|e| / 2M + 3``
   * - Model mismatches and monitor errors
     - 0
     - 0
