Protection
==========

.. note::

   imb_prot is not built yet. This page holds the rules it must follow, so
   that the units built now and the test plan agree with it. Until it exists,
   the sequencer fault and the gate-stage interlock error trip the gate stage
   directly, and ``i_desat`` and ``i_trip_n`` are not connected.

Fault sources
-------------

Each source has an enable bit and is latched in imb_prot only. When several
sources assert in the same clock, the first fault is recorded by the fixed
priority of ``imb_pkg::fault_e`` (lowest code first). Sources that are
themselves states elsewhere (the supervisor's TRIP state, a sequencer overrun,
the watchdog) arrive as one-clock events, so they never hold a clear back.

Trip path
---------

From the first clock a source is asserted inside imb_prot, every outer gate is
low within 16 clocks and no gate rises. Each inner gate goes low once its outer
partner has been low for the programmed dead time. The pin paths add two
synchronizer clocks and the programmed deglitch time before a source asserts.

Trip bus and clear
------------------

``o_trip`` is driven by locally originated faults only. The trip input
``i_trip_n`` is a source like any other, but it never blocks a host clear,
because on a bus that loops back to ``i_trip_n`` the stage's own ``o_trip``
would otherwise hold the bus and refuse every clear.

A clear is refused while a local external or measured source (over-current
comparator, desat, DC limits, modulator clock) is still active. An accepted
clear releases ``o_trip`` at once and keeps the gates off for a programmable
bus settling time (the loop delay of the trip bus). At the end of that time
the trip input is sampled again, and the stage trips again at once if another
stage still holds the bus.

Integrators while tripped
-------------------------

While the gates are disabled or tripped, every integrator of imb_cc and
imb_outer is held at its reset value and released on the first tick with the
gates enabled. imb_cc does this now through its engine condition ``run``.
imb_outer must do the same for the DC-link voltage integrator, so that a long
precharge before the first start does not wind it up.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Case
     - Expected
   * - ``o_trip`` looped to ``i_trip_n``, desat fault, desat released, clear
     - The clear is accepted, ``o_trip`` falls, the input is sampled after
       the settling time and finds the bus idle, and the stage can restart.
   * - Two stages on one bus, each with a local fault, both released, both
       cleared
     - Both clears are accepted and both stages restart.
   * - Clear while another stage holds the bus
     - The clear is accepted, then the stage trips again on the trip input
       after the settling time.
   * - Supervisor TRIP, clear, restart and an overrun trip, clear, restart
     - Each clear is accepted and the stage restarts.
   * - Long precharge with the gates off, then start
     - The DC-link and current integrators are at their reset values on the
       first enabled tick.
