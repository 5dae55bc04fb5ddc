Control datapath
================

imb_ctrl holds the three engine units that run every tick (imb_sync, imb_cc
and imb_mod), imb_outer, which runs every fourth tick, and the one shared
CORDIC. It adds no arithmetic of its own. It starts every unit on the same
frame strobe, passes each unit's exports to the units that read them, merges
the two CORDIC clients, collects the normalised channels for the auto offset
and gathers the observation points of the recorder. The instances are
``u_sync``, ``u_cc``, ``u_mod``, ``u_outer`` and ``u_cordic``, and each
unit's engine is ``u_eng`` inside it.

Connections
-----------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
   * - ``i_start``, ``i_frame``, ``i_run``
     - port
     - all three units, ``i_start`` also to the CORDIC
   * - ``i_t_half``
     - port
     - imb_mod
   * - ``i_sync_coef``, ``i_cc_coef``, ``i_mod_coef``
     - port
     - the unit of the same name
   * - ``o_sync_exp``
     - imb_sync
     - imb_cc, imb_mod and the port
   * - ``o_cc_exp``
     - imb_cc
     - imb_mod and the port
   * - ``o_mod_exp``
     - imb_mod
     - imb_cc and the port
   * - ``o_shadow_req``, ``o_shadow``, ``o_cmp_sat``
     - imb_mod
     - port
   * - ``o_sync_flags``
     - imb_sync
     - port
   * - ``o_sync_done``, ``o_cc_done``, ``o_mod_done``, ``o_outer_done``
     - each unit
     - port
   * - ``i_apex``, ``i_tripped``, ``i_outer_phase``, ``i_outer_cfg``,
       ``i_outer_coef``
     - port
     - imb_outer, and ``host_ref`` of ``i_outer_cfg`` to imb_cc
   * - ``o_dc_exp``
     - imb_mod
     - imb_outer and the port
   * - ``o_vlim``, ``o_vlim_valid`` of imb_mod
     - imb_mod
     - imb_cc, the linear range for the cut of the positive references
   * - ``imax`` of ``i_outer_coef``
     - port
     - imb_cc, the current limit of the cut
   * - ``o_outer_exp``
     - imb_outer
     - imb_cc and the port
   * - ``o_outer_stat``, ``o_sup_trip_evt``, ``o_sup_change_evt``
     - imb_outer
     - port
   * - ``o_obs``
     - every unit
     - port (recorder observation points, codes ``OBS_*`` of imb_pkg)

The run input goes to every unit unchanged, and each unit samples it at F.

The recorder state word ``OBS_STATE`` carries the supervisor state in bits
13:12 and the flags of the cut in bits 25 (``cut_d_act``), 26
(``cut_q_act``) and 27 (``cut_ilim``). imb_top adds the fault bits.

Latency
-------

The shadow load follows F by 398 clocks in every tick, outer ticks
included (``make test-ctrl_random``), against the limit of 480. imb_mod sets
it, and the other units finish inside it. imb_cc ends at F+180 and exports
the positive voltage reference at its step 170 (valid from F+174), which
imb_mod reads first at its step 215, and imb_mod reads the anchor of imb_cc
in clocks F+166 and F+167. The cut of the positive references runs between
the apex and F (Current control, Timing), so it does not move the shadow
load.

CORDIC
------

imb_sync and imb_mod each drive a request, a mode and the operands x, y and
z. Only the owner of the current slot of ``CORDIC_SLOTS`` may request, so the
wrapper ORs the two requests, takes the mode and operands from imb_sync when
it requests and from imb_mod otherwise, and passes the owner of the request
(``OWN_SYNC``, ``OWN_MOD`` or ``OWN_NONE``) to the CORDIC, which checks it
against the slot. The result goes to both units, with ``i_cordic_valid``
asserted only for the unit named in ``o_owner``. An assertion fails when both
units request in the same clock.

Normalised channels
-------------------

``o_norm`` carries the normalised value of every channel, in the channel
order of imb_pkg: va, vb, vc from imb_sync, the six currents from imb_cc, Vp
and Vn from imb_mod, and the spare channel 11 from imb_sync. The values are
engine registers, so each one changes only at its unit's normalisation step.
The exception is channel 11, whose register r18 of imb_sync holds a DSOGI
intermediate from F+33 to F+57 (Grid synchronisation, Timing). No apex can
fall there, and an assertion fails at an apex before F+58.

``o_norm_valid`` is asserted for one clock, in the clock after the last of
the three ``o_done`` of a tick. By then every unit has written its
normalised channels, and none writes them again before the next F. It is
not asserted in a tick in which a unit does not finish, for example after a
reset in mid-tick.
