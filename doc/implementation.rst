Implementation
==============

The chip is laid out with the OpenROAD flow scripts on IHP SG13G2 at the one
80 MHz clock. At 123,732 cells (``make synth``, table below) it is past the
40,000 cells up to which the specification lays a design out whole, so it is
cut into eleven blocks.
Each block is laid out alone from the same configuration
(``syn/orfs/config.mk``) and the same timing constraints
(``syn/orfs/unit.sdc``). A block is signed off when every net is
routed, the detailed router leaves no violation, and neither setup nor hold
slack is negative at the slow and the fast corner with the extracted
parasitics.

Synthesis
---------

``make synth`` synthesizes the whole chip with Yosys (``read_slang``), maps
it to the SG13G2 cells, times it at the slow corner (1.08 V, 125 C) at
80 MHz before placement, and lists the area of every unit and the
multipliers that synthesis inferred. It needs ``$PDK_ROOT`` and takes
about five minutes. The table below comes from one run on tree c151cb8,
whose RTL is that of this tree. The worst path runs from the write-control
pipeline of the imb_mod engine to its register file, with +1.111 ns of
slack, and no path runs from an input port to an output port. Exactly four
32x18 multipliers are inferred, one in each engine.

.. list-table:: Area per unit, slow-corner library (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
   * - imb_sdm
     - 7,410
     - 122,657
   * - imb_prot
     - 5,062
     - 65,565
   * - imb_pwm
     - 3,981
     - 53,323
   * - imb_eng in imb_sync
     - 14,934
     - 224,845
   * - imb_eng in imb_cc
     - 16,237
     - 265,235
   * - imb_eng in imb_outer
     - 8,992
     - 137,469
   * - imb_eng in imb_mod
     - 12,939
     - 192,645
   * - imb_cordic
     - 7,153
     - 84,890
   * - imb_sync
     - 3,035
     - 42,041
   * - imb_cc
     - 3,528
     - 40,696
   * - imb_outer
     - 5,545
     - 72,820
   * - imb_mod
     - 4,363
     - 51,315
   * - imb_seq
     - 1,122
     - 17,334
   * - imb_regs
     - 27,146
     - 418,446
   * - imb_rec without the macro
     - 2,034
     - 21,608
   * - RM_IHPSG13_1P_512x64_c2_bm_bist
     - 1
     - 150,102
   * - imb_top glue
     - 250
     - 5,334
   * - Total
     - 123,732
     - 1,966,324

Against the table before it (tree 178ce2d) the chip is 900 um2 larger.
imb_regs lost 2,600 um2 with the multiplexer that drove the recorder word
to ``o_prdata``, because the word now goes into the response flops. With
the same RTL the imb_mod engine came out 3,800 um2 larger, imb_sync 400 um2
larger, and imb_cc and imb_cordic a few hundred um2 smaller, which is the
spread of ABC described below.

The chip total moves by a few thousand um2 between runs of
the same units (the imb_mod engine by 4,100 um2 between two runs with the
same imb_mod), because ABC maps the
whole chip at once. imb_regs is the largest unit because every
coefficient bank is held as a pending and an active copy. The helper of
imb_outer is idle while imb_cc uses its own, so one shared helper would
save about 90 flops and a 34-bit subtractor.

Flops that could go
~~~~~~~~~~~~~~~~~~~

``make synth`` of tree c151cb8 maps 14,193 flops. Each unit was synthesized alone with a generic
``synth -flatten`` and its flops grouped by register, and each candidate
below was checked against the rule that makes it safe. That rule was added
as a simulation-only assertion on a copy of the tree and held in
``ctrl_random``, ``top_profile``, ``top_osr``, ``top_watchdog``,
``top_commit_trip``, the second run of ``top_sag``, ``top_overmod_sag`` and
the unit tests of imb_sdm, imb_pwm, imb_seq, imb_sync, imb_mod and
imb_cordic. None of them has been removed, and together they come to about 571
flops (4.0 %).

.. list-table:: Flops that could go
   :header-rows: 1

   * - Unit
     - Register
     - Flops
     - Why it can go
   * - imb_sdm
     - ``frame_raw_r`` of the channels other than the converter currents,
       and ``frame_norm_r``
     - 257
     - The decimator keeps its sums until the first capture of the next
       window, at least 40 clocks after the strobe, and the last reader of
       these words is done by F + 22. The 40-clock rule then also carries
       the calibration.
   * - imb_cc and imb_outer
     - one divide and square-root helper for both
     - 96
     - imb_cc uses its helper only in the cut before F, and imb_outer only
       from F + 177 to F + 305.
   * - imb_mod
     - next copies of the applied-limit differences and flags
     - 66
     - The engine is idle from F + 404 to the next F, so at F its
       registers equal the next copies.
   * - imb_seq
     - ``shadow_r``
     - 51
     - No step writes the compare registers of imb_mod between the request
       and the load clock.
   * - imb_sync
     - ``omega_nxt_r``
     - 27
     - It is an exact copy of an engine register.
   * - imb_sync, imb_mod, imb_cordic
     - one shared tick clock counter
     - 18
     - The three counters have the same reset, start and saturation.
   * - imb_pwm, imb_sync, imb_sdm
     - narrower fields (``want_r``, ``rest_r``, the vectoring angle and
       magnitudes, five decimator counters), ``to_apex_r``, and the
       ``t_half_r`` copy of imb_mod
     - 56
     - Their bounds follow from the 15-bit T_HALF, R of at most 256 and the
       20-bit CORDIC angle. ``to_apex_r`` would cost a subtractor, and the
       ``t_half_r`` copy differs in an overrun tick in which the host
       changes T_HALF.

Running a layout
----------------

You need the flow in ``$FLOW_HOME`` and the PDK in ``$PDK_ROOT``. The
command is::

   make pnr BUILD=<folder> PNR_UNITS="<block> ..." NUM_CORES=3

``syn/orfs/pnr.sh`` copies ``rtl/`` and ``syn/orfs/`` into
``<folder>/pnr/<block>/src`` first, so edits in your tree cannot reach a
running layout, and writes the commit and any uncommitted change of the two
folders to ``commit.txt`` beside it. It then runs every stage of the flow up
to the routed and extracted design (log in ``flow.log``) and calls
``syn/orfs/check.sh`` on the result. Blocks given together run one after the
other. The flow takes from 20 minutes to several hours per block on three
cores (see the results below), so you should start it in the background
under ``nice`` and give each concurrent run its own copy of the tree.

Flow settings
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - slang
     - Reads the SystemVerilog of ``rtl/imb_top.f`` as the other targets do.
   * - ``SYNTH_ARGS``
     - ``-noabc -booth``
     - The coarse Yosys pass maps the multipliers with Booth encoding and
       leaves the gate mapping to the flow's ABC script.
   * - ``ABC_AREA``
     - 1
     - Area is the ruling constraint.
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 32768
     - The schedule tables and the CORDIC angle table are constant ROMs that
       Yosys maps into gates, but the flow counts them as memories.
   * - ``REMOVE_ABC_BUFFERS``
     - 1
     - The reset port drives every flop through one unbuffered net in the
       floorplan, so timing is repaired after placement, when the reset has
       been buffered.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``, ``CORE_MARGIN``
     - 45 %, 0.60, 20 um
     - The IHP power ring needs 20 um between core and die. imb_rec has
       its own values (below).
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``,
       ``ROUTING_LAYER_ADJUSTMENT`` of imb_sync, imb_cc, imb_outer, imb_mod
       and imb_regs
     - 35 %, 0.42, 0.30
     - The spread and router headroom that made the imb_rec block clean.
   * - ``HOLD_SLACK_MARGIN``, ``TNS_END_PERCENT``
     - 0.1 ns, 100
     - Hold is repaired with margin on every failing endpoint. A flop and
       its output buffer meet the output side of the hold contract with
       this margin, so the padding falls on the inputs (see Timing
       constraints).
   * - ``CORNERS``
     - slow fast
     - slow is 1.08 V and 125 C, fast is 1.32 V and -40 C.

Timing constraints
------------------

Every block is laid out with ``syn/orfs/unit.sdc``. An output of a block has
a budget, the latest time after the block's own clock edge at which it may
settle. The input that it drives arrives at that budget plus a glue
allowance for the gates of imb_top and imb_ctrl and the wires between the
blocks. A path from block A to block B thus meets the period in the chip
when A meets its output budget and B meets its input delay in their own
layouts, and every pair of budgets leaves the 12.25 ns of the period less
the uncertainty.

The port delays of a block are referenced to the clock pin of one of its own
flops (``-reference_pin``), the first in sorted order of the clock pins that
``all_registers`` returns. Before clock tree synthesis this is the ideal
edge. Afterwards a port path is launched or captured at the propagated
clock arrival on that pin, so the block's own insertion delay appears on
both sides of a port path and hold repair does not pad a shallow input by
it. This models a neighbouring flop behind the same insertion delay as the
block's own flops, which places a requirement on the chip:

.. important::

   The chip's clock tree must deliver ``clk`` to the flops of every block
   and to the glue flops of imb_top within the clock uncertainty of 0.25 ns
   of one another. No layout of a single block checks this, and no
   top-level layout exists, so the skew between blocks must be checked
   when the blocks are joined.

The chip pins of a block are timed against the virtual clock ``chip_clk``,
which has no latency and stands for the chip's clock pin. The clock
insertion delay from the chip's clock pin to a block's flops therefore
counts against the chip's port constraints, as it will in the chip.

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Constraint
     - Value
     - Applies to
   * - Clock ``clk``
     - 12.5 ns, uncertainty 0.25 ns
     - ``i_clk``
   * - Virtual clock ``chip_clk``
     - 12.5 ns, uncertainty 0.25 ns
     - Ports that are chip pins
   * - Output delay, maximum
     - 12.5 - 0.25 - budget
     - Every output that is not a chip pin, on ``clk`` at the reference pin
   * - Output delay, minimum
     - 0.25 ns, equal to the uncertainty that the block's own hold check
       adds, so that the output is checked against the reference edge
     - Every output that is not a chip pin, on ``clk`` at the reference pin
   * - Input delay, maximum
     - budget of the driving output + glue allowance
     - Every input that is not a chip pin, on ``clk`` at the reference pin
   * - Input delay, minimum
     - 0 ns
     - Every input that is not a chip pin, on ``clk`` at the reference pin
   * - Input delay, maximum and minimum
     - 3.0 ns, 0.5 ns
     - APB inputs of imb_regs, on ``chip_clk``, as in ``syn/imb_top.sdc``
   * - Output delay, maximum and minimum
     - 3.0 ns, 0 ns
     - ``o_pready``, ``o_prdata``, ``o_pslverr``, ``o_irq``, ``o_sd_clk``,
       ``o_sync``, ``o_trip`` and ``o_gate`` on ``chip_clk``, as in
       ``syn/imb_top.sdc``. ``o_gate`` also drives imb_prot and keeps its
       budget on ``clk`` as well
   * - Driving cell
     - ``sg13g2_buf_2``
     - Every input but ``i_clk``
   * - Load
     - 0.02 pF
     - Every output

The hold contract between blocks is that no port of a block changes before
the reference clock edge, and every block may rely on it. The flow repairs
hold with a margin of 0.1 ns (``HOLD_SLACK_MARGIN``). At the fast corner a
flop and the output buffer that the flow inserts after it take about
0.19 ns (in the imb_seq layout of ``make pnr PNR_UNITS=imb_seq``, 0.114 ns
from clock to Q and 0.075 ns through the buffer), so a flop-driven output
meets its side of the contract with the margin and is not padded. The 0.25 ns of hold
uncertainty and the margin are paid on the input side instead, by delay
cells on the shallow paths from an input to a flop, which have setup room.

One connection has a later hold contract. The events ``o_trigger_evt`` and
``o_done_evt`` of imb_rec pass several gates after the flops, so imb_rec
guarantees that they do not change before 0.3 ns after its edge, and bits
20 and 19 of ``i_evt`` of imb_regs rely on it. These bits end the longest
chain (below), which leaves no setup room for a delay cell in front of the
arm flop of the recorder.

The glue allowances cover the gates of imb_top and imb_ctrl on a
connection, timed in the netlist of ``make synth`` at the slow corner with
ideal clocks, and the wires between blocks:

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Connection
     - Allowance
     - Glue
   * - Direct
     - 0.5 ns
     - Wires only
   * - One or two gates
     - 0.8 ns
     - The edge detectors into ``i_evt`` of imb_regs (0.17 to 0.20 ns), the
       cut flags of ``imb_regs_cut`` (0.26 ns) and the CORDIC valid
       qualifier into ``i_cordic_valid`` of imb_sync (0.17 ns)
   * - ``run``
     - 0.9 ns
     - ``GATE_EN`` and not ``o_gate_block`` (0.30 to 0.34 ns), on a net
       that reaches ``i_run`` of five blocks
   * - ``los_evt``
     - 1.0 ns
     - The edge detector of the loss of sync into ``i_los_evt`` of imb_prot
   * - CORDIC request merge
     - 1.5 ns
     - The buffer tree of the select from ``o_cordic_req`` of imb_sync into
       98 multiplexers (0.72 to 0.94 ns), into every input of imb_cordic
       but ``i_start``
   * - Reset
     - 1.2 ns
     - The reset synchronizer of imb_top to ``i_rst_n`` of every block,
       which must be buffered across the chip

The asynchronous pins of the chip (``i_rst_n``, ``i_sd_clk``, ``i_sd_data``,
``i_sync``, ``i_desat``, ``i_trip_n``) reach only the synchronizers of
imb_top, so every block sees them as outputs of a glue flop with the flop
budget.

An output that a flop drives has the flop budget of 1.0 ns. It covers the
clock to port delay at the slow corner (0.32 to 0.51 ns in the synthesized
netlist, and up to 0.65 ns on the heavily loaded ``o_tick[1:0]`` of
imb_seq), the output buffer that the flow inserts (about 0.18 ns in the
imb_seq layout) and a wire, so an input that a flop drives directly arrives
at 1.5 ns. The table below lists every other budget. A decoded
output has room for its output buffer and a wire across the die, taken from
sinks that have room.

.. list-table:: Budgets other than 1.0 ns, after the block's own clock edge
   :header-rows: 1
   :widths: 17 27 9 47

   * - Block
     - Outputs
     - Budget
     - Inputs that take the budget, with their allowance
   * - imb_seq
     - ``o_stat``, ``o_outer_phase``
     - 1.5 ns
     - ``i_seq_stat`` of imb_regs, ``i_outer_phase`` of imb_outer (direct)
   * - imb_sdm
     - ``o_sat``, ``o_stat``
     - 2.0 ns
     - ``i_sat`` of imb_prot, ``i_sdm_stat`` of imb_regs (direct)
   * - imb_cc
     - ``o_done``
     - 2.5 ns
     - ``i_cc_done`` of imb_seq and imb_outer (direct)
   * - imb_mod
     - ``o_shadow_req``, ``o_cmp_sat``
     - 2.5 ns
     - ``i_shadow_req`` of imb_seq (direct), bit 5 of ``i_evt`` of imb_regs
       (gates)
   * - imb_sdm
     - ``o_bit_push``
     - 2.8 ns
     - Passed through from the pin synchronizers. ``i_bit_push`` of
       imb_prot (direct)
   * - imb_sdm
     - ``o_bits``
     - 3.0 ns
     - Passed through from the pin synchronizers, with a delay cell of hold
       repair. ``i_bits`` of imb_prot (direct)
   * - imb_prot
     - ``o_tripped``
     - 3.0 ns
     - ``i_tripped`` of imb_outer (direct), bit 10 of ``i_evt`` of imb_regs
       (gates)
   * - imb_cc
     - ``o_exp[16:9]`` (cut tick)
     - 3.0 ns
     - The reference tick of imb_outer, passed through. ``i_cc_exp[16:9]``
       of imb_mod and imb_outer (direct)
   * - imb_seq
     - ``o_shadow_wr``
     - 3.0 ns
     - Follows ``i_apex``. ``i_shadow_wr`` of imb_pwm (direct)
   * - imb_pwm
     - ``o_to_apex``, ``o_apex_peak``
     - 3.0 ns
     - ``i_to_apex`` of imb_sdm (direct). ``o_apex_peak`` is not connected
       in imb_top
   * - imb_cc
     - ``o_exp[7:6]`` (cut flags)
     - 3.5 ns
     - ``i_cc_exp[7:6]`` of imb_mod and imb_outer (direct), bits 22 and 21
       of ``i_evt`` of imb_regs (gates)
   * - imb_prot
     - ``o_gate_block``
     - 3.5 ns
     - ``i_trip`` of imb_pwm (direct), ``i_run`` of imb_prot, imb_sync,
       imb_cc, imb_mod and imb_outer (``run``)
   * - imb_rec
     - ``o_busy``
     - 4.0 ns
     - Follows ``i_apex`` and the reset. ``i_rec_busy`` of imb_regs (direct)
   * - imb_sync, imb_mod
     - ``o_cordic_*``
     - 5.0 ns
     - Every input of imb_cordic but ``i_start`` (CORDIC request merge)
   * - imb_regs
     - ``o_rec_rd``
     - 6.0 ns
     - Decoded from the APB pins (3.0 ns after the chip's clock edge) and
       ``i_rec_busy``, with a delay cell of hold repair. ``i_rd`` of imb_rec
       (direct)
   * - imb_prot
     - ``o_stat``
     - 6.0 ns
     - ``i_prot_stat`` and ``i_glb_stat`` of imb_regs, ``i_obs`` of imb_rec
       (direct)
   * - imb_prot
     - ``o_clear_refused_evt``
     - 6.5 ns
     - Bit 16 of ``i_evt`` of imb_regs (direct)
   * - imb_rec
     - ``o_rd_data``
     - 7.0 ns
     - The macro, 6.42 to 6.56 ns from ``A_CLK`` to ``A_DOUT`` at the slow
       corner. ``i_rec_data`` of imb_regs (direct)
   * - imb_prot
     - ``o_fault_evt``
     - 7.4 ns
     - ``i_fault_evt`` of imb_rec, bit 15 of ``i_evt`` of imb_regs (direct)
   * - imb_rec
     - ``o_trigger_evt``, ``o_done_evt``
     - 10.5 ns
     - Bits 20 and 19 of ``i_evt`` of imb_regs (direct)

A through path that is shorter than the hold contract at the fast corner
(``o_exp[16:9]`` of imb_cc, ``o_bits`` of imb_sdm, ``o_rec_rd`` of imb_regs,
the CORDIC operands of imb_mod) gets a delay cell of about 0.73 ns at the
slow corner from hold repair, and its budget has room for it. ``i_los_evt``
of imb_prot takes the flop budget and the ``los_evt`` allowance, because
the loss of sync flag behind it comes from a flop of imb_sync.

The reset input ``i_rst_n`` of every block arrives at 2.2 ns (flop budget
and reset allowance).

Four chains cross more than two blocks in one clock and set the largest
budgets. Each adds up to the 12.25 ns. The figure in parentheses is the
delay that the side takes in the synthesized netlist (below).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Chain
     - Shares of the 12.25 ns (ns)
   * - ``o_prot_cfg`` of imb_regs, ``i_cfg`` to ``o_fault_evt`` of
       imb_prot, ``i_fault_evt`` to ``o_done_evt`` and ``o_trigger_evt``
       of imb_rec, ``i_evt`` to the arm flop of imb_regs
     - 1.0 + 0.5 + 5.9 (5.22 used) + 0.5 + 2.6 (2.17 used) + 0.5 + 1.25
       (0.53 used)
   * - ``o_apex`` of imb_pwm, ``i_apex`` to ``o_busy`` of imb_rec,
       ``i_rec_busy`` to ``o_rec_rd`` of imb_regs, ``i_rd`` to the macro
     - 1.0 + 0.5 + 2.5 (0.93 used) + 0.5 + 1.5 (0.26 used) + 0.5 + 5.75
       (0.66 used)
   * - ``o_gate_block`` of imb_prot, ``run``, ``i_run`` to ``o_fault_evt``
       of imb_prot, then as the first chain
     - 3.5 + 0.9 + 3.0 (1.90 used) + 0.5 + 2.6 + 0.5 + 1.25
   * - The macro of imb_rec to ``o_rd_data``, ``i_rec_data`` to the APB
       response flops of imb_regs
     - 7.0 (6.47 used) + 0.5 + 4.75

A recorder data read waits one clock, and imb_regs takes the word into its
APB response flops, so no path runs from the macro to the chip pin
``o_prdata``.

Every output budget covers its clock to port delay, and every path through
a block fits between its input delay and its output budget. The figures
here and in the chain table come from the netlist of ``make synth`` (the
run in Synthesis above), timed block by block with ``unit.sdc`` at the slow
corner in OpenSTA. No make target runs this timing. A side that ends at a
flop or a macro pin includes the setup time of that pin. Every side of a
port path takes at most 85 % of its share, which leaves the rest for
placement and wires, except these four:

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Block
     - Side
     - Delay of the share
   * - imb_mod
     - ``i_cc_exp`` to ``damp_bound_r`` of the limiter
     - 10.50 of 10.75 ns (98 %)
   * - imb_rec
     - The macro to ``o_rd_data``
     - 6.47 of 7.0 ns (92 %)
   * - imb_pwm
     - Flops to ``o_apex_peak``
     - 2.68 of 3.0 ns (89 %)
   * - imb_prot
     - ``i_cfg`` to ``o_fault_evt``
     - 5.22 of 5.9 ns (88 %)

``o_apex_peak`` is not connected in imb_top, so only the imb_pwm layout has
to meet it.

Blocks
------

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - Block (``IMB_UNIT``)
     - Contains
     - Reason for the cut
   * - ``imb_sync``
     - imb_sync and its engine
     - The engine is instantiated inside its unit and runs from the unit's
       own schedule table.
   * - ``imb_cc``
     - imb_cc and its engine
     - As imb_sync.
   * - ``imb_outer``
     - imb_outer, its engine, supervisor and divide and square-root helper
     - As imb_sync.
   * - ``imb_mod``
     - imb_mod, its vector limit and its engine
     - As imb_sync.
   * - ``imb_cordic``
     - The CORDIC
     - It is shared by imb_sync and imb_mod, so it belongs to neither.
   * - ``imb_sdm``
     - Capture, decimators and offset
     - Unit of imb_top.
   * - ``imb_prot``
     - Protection
     - Unit of imb_top.
   * - ``imb_pwm``
     - PWM and gate stage
     - Unit of imb_top.
   * - ``imb_seq``
     - Tick sequencer
     - Unit of imb_top.
   * - ``imb_regs``
     - APB register block and coefficient banks
     - Unit of imb_top, the largest (27,146 cells in ``make synth``).
   * - ``imb_rec``
     - Recorder logic and the ``RM_IHPSG13_1P_512x64_c2_bm_bist`` macro
     - Only this block carries the macro views.

The glue of imb_top and imb_ctrl (synchronizers and CORDIC arbitration, a
few hundred cells) is not laid out.

Recorder macro
--------------

The imb_rec block reads the macro's Liberty at both corners and at the
typical corner, its LEF and its GDS. The die is 900 x 400 um with a core of
860 x 360 um, because the macro is 784.48 x 191.34 um and the macro placer
finds no solution in a core this narrow. ``syn/orfs/macro.tcl`` places the
macro instead, in R0 along the top of the core with its pins facing down
into the standard cells.

All 348 signal and clock pins of the macro are 0.26 um wide Metal2 shapes
along its bottom edge. ``macro.tcl`` reads them from the LEF and stops the
run if any of them is on another layer or away from the bottom edge,
because the snapping below assumes that edge. The Metal2 tracks of the
platform run every 0.42 um and the Metal3 tracks every 0.48 um, both from
the die origin. The pins are not on one pitch (neighbours sit 0.51 um apart
and more), so no origin puts every pin on a track. The script therefore
centres the macro, puts its top edge 10 um below the core, and then moves it
by less than one pitch: in x to where the most pins are crossed by a Metal2
track, and in y to where a Metal3 track runs through the pin centres.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Value
   * - Macro origin
     - (57.79, 176.51) um, R0
   * - Pins crossed by a Metal2 track
     - 229 of 348
   * - Routing blockage
     - Metal1, Metal3 and Metal4 over the whole macro. Metal2 over the
       macro from 0.68 um above its bottom edge, so the pins stay reachable
       from below
   * - Placement halo
     - 20 um on every side, clipped to the core
   * - Unit pins
     - Not on the top edge, nor above 150 um on the left and right edges
   * - Placement density
     - 0.42
   * - Global routing layer adjustment
     - 0.30 on Metal2 to Metal5, in place of the platform's 0.05

The routing blockage follows the macro datasheet, which uses every layer up
to Metal4. The LEF itself blocks all of Metal1 and Metal3 but only parts of
Metal2 and Metal4. Signal routing can therefore cross the macro on Metal5
only. The halo is built from four placement blockages beside the macro,
because the macro placer stops (MPL-0065) when one blockage also covers the
macro. It keeps a 20 um channel free of cells below the pins, where their
Metal2 stubs fan out. The unit pins are kept off the edges that the macro
shares with the die, so that no net has to pass around the macro to reach
the cells below it.

The cells of imb_rec fill only about a third of the rows below the macro,
but they carry the nets of 1,173 unit pins and 348 macro pins. At the common
density of 0.60 the placer packed them to 50 to 79 % in the middle of the
rows and left the ends nearly empty. The detailed router then had 6,334
violations after its first pass and 3,512 after its second, nearly all
Metal2 shorts and spacing violations between internal nets in those rows.
The lower density spreads the cells over the rows, and the larger layer
adjustment leaves 30 % of the tracks of every routing layer out of the
global router's capacity, for the detailed router.

The power grid (``syn/orfs/pdn.tcl``) is the platform grid with one macro
grid added. The macro brings VDD!, VDDARRAY! and VSS! up as Metal4 columns.
Metal5 stripes every 20 um cross them and are picked up by the TopMetal1
stripes of the core grid. VDD! and VDDARRAY! both join VDD.

Checking a run
--------------

``syn/orfs/check.sh <run folder> <block>`` judges a finished layout. It reads
the final database in OpenROAD and times the routed netlist in OpenSTA with
the extracted parasitics at both corners, then prints one figure per line and
PASS or FAIL. It times against the constraints that the run wrote
(``6_final.sdc``). Give ``syn/orfs/unit.sdc`` of a later tree as a third
argument to sign a finished layout off against budgets that changed after
its run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Source and rule
   * - Router DRC
     - The last ``Number of violations`` of the detailed router log, which
       must equal the number of violations listed in ``5_route_drc.rpt``.
       Must be 0.
   * - Unrouted nets
     - Signal nets of the final database with two or more terminals and no
       wire. Must be 0.
   * - Cells
     - Instances of the final database other than fill and decap cells.
       Tie and hold-buffer cells are counted.
   * - Area and utilization
     - ``report_design_area`` of the final database.
   * - Die
     - Die area of the final database.
   * - Clock period
     - Period of ``clk`` after the final SDC is read. Must equal the period
       in ``unit.sdc``.
   * - Setup and hold slack
     - Worst slack at the slow and the fast corner. Each must be a finite
       figure of at most three integer digits and must not be negative.

The check fails, with a message naming the file, when any of these holds:

- A routed or extracted result of the flow (``6_final.odb``, ``.v``,
  ``.sdc``, ``.spef``) or the route log is missing or empty.
- The route log has no violation count, or ``5_route_drc.rpt`` is missing
  or lists another number of violations.
- Either tool prints a line that begins with an error, or a warning other
  than the SPEF lines that name antenna diodes (the final netlist leaves
  the diodes out, so the timer drops their pin load, and the check prints
  how many such lines it read) and the refusal to propagate the virtual
  clock ``chip_clk``, which the flow writes into ``6_final.sdc`` with every
  other clock.
- A figure is missing, given twice or cannot be read as a number.
- A ``result`` line carries a key that the check does not know.
- The slack is about 1e30, which OpenSTA reports when no path is
  constrained.

Results
-------

The flow is the installed OpenROAD flow scripts with OpenROAD 26Q2 and
Yosys 0.69, the same for every run. RTL is the commit of the tree that was
laid out, as written to ``commit.txt`` by ``pnr.sh``. The RTL of each block
in that tree is the RTL of this tree. The budgets of those trees differ from
this tree's on a few ports (the CORDIC operands of imb_sync and imb_mod had
4.0 ns, ``o_prot_cfg`` of imb_regs 0.9 ns and ``i_cfg`` of imb_prot 1.4 ns,
the recorder events no hold contract of their own), so every figure below
comes from ``syn/orfs/check.sh`` on the finished layout with
``syn/orfs/unit.sdc`` of this tree as its third argument. Cells exclude fill and decap cells and
include tie and hold-buffer cells. The hold column gives the delay cells
that hold repair inserted and their area.

.. list-table::
   :header-rows: 1
   :widths: 8 7 12 6 7 8 7 5 4 4 10 10 7

   * - Block
     - RTL
     - Target
     - Cells
     - Area (um2)
     - Hold cells (um2)
     - Die (um)
     - Util.
     - DRC
     - Unrouted
     - Setup slack slow / fast (ns)
     - Hold slack slow / fast (ns)
     - Flow time
   * - ``imb_sdm``
     - 606887a
     - ``make pnr PNR_UNITS=imb_sdm``
     - 13,259
     - 178,767
     - 1,592 (25,997)
     - 585.3 x 585.3
     - 61 %
     - 0
     - 0
     - +0.196 / +0.683
     - +0.292 / +0.035
     - 152 min on 2 cores
   * - ``imb_prot``
     - 606887a
     - ``make pnr PNR_UNITS=imb_prot``
     - 8,868
     - 95,646
     - 509 (8,312)
     - 468.5 x 468.5
     - 53 %
     - 0
     - 0
     - +0.419 / +1.241
     - +0.459 / +0.036
     - 232 min on 2 cores
   * - ``imb_pwm``
     - 9f6d093
     - ``make pnr PNR_UNITS=imb_pwm``
     - 6,979
     - 81,831
     - 619 (10,108)
     - 429.8 x 429.8
     - 55 %
     - 0
     - 0
     - +0.322 / +0.724
     - +0.437 / +0.051
     - 83 min on 2 cores
   * - ``imb_seq``
     - 606887a
     - ``make pnr PNR_UNITS=imb_seq``
     - 2,300
     - 29,479
     - 296 (4,834)
     - 252.4 x 252.4
     - 67 %
     - 0
     - 0
     - +0.120 / +0.699
     - +0.447 / +0.045
     - 16 min on 2 cores
   * - ``imb_rec``
     - 606887a
     - ``make pnr PNR_UNITS=imb_rec``
     - 5,200
     - 197,065
     - 368 (6,009)
     - 900.0 x 400.0
     - 65 %
     - 0
     - 0
     - +0.102 / +0.725
     - +0.412 / +0.043
     - 36 min on 2 cores
   * - ``imb_cordic``
     - 606887a
     - ``make pnr PNR_UNITS=imb_cordic``
     - 11,211
     - 113,090
     - 356 (5,813)
     - 535.8 x 535.8
     - 46 %
     - 0
     - 0
     - +0.448 / +0.755
     - +0.444 / +0.055
     - 149 min on 2 cores
   * - ``imb_sync``
     - 9f6d093
     - ``make pnr PNR_UNITS=imb_sync``
     - 28,769
     - 347,659
     - 2,063 (33,688)
     - 938.4 x 938.4
     - 43 %
     - 0
     - 0
     - +0.213 / +0.659
     - +0.462 / +0.028
     - 341 min on 2 cores
   * - ``imb_outer``
     - 9f6d093
     - ``make pnr PNR_UNITS=imb_outer``
     - 24,658
     - 276,535
     - 1,599 (26,111)
     - 849.2 x 849.2
     - 42 %
     - 0
     - 0
     - +0.373 / +0.744
     - +0.400 / +0.004
     - 338 min on 2 cores
   * - ``imb_mod``
     - 9f6d093
     - ``make pnr PNR_UNITS=imb_mod``
     - 27,098
     - 313,321
     - 1,472 (24,037)
     - 911.6 x 911.6
     - 42 %
     - 0
     - 0
     - +0.074 / +0.621
     - +0.415 / +0.054
     - 353 min on 2 cores
   * - ``imb_cc``
     - 9f6d093
     - ``make pnr PNR_UNITS=imb_cc``
     - 35,820
     - 413,881
     - 2,036 (33,247)
     - 1100.9 x 1100.9
     - 37 %
     - 0
     - 0
     - +0.193 / +0.663
     - +0.394 / +0.044
     - 394 min on 2 cores

The blocks were laid out beside each other with ``NUM_CORES=2``
(``NUM_CORES=3`` for imb_regs) on one 8-core machine that also ran up to
eight other layouts and a ``.ci/run``, so a flow time is not the time of a
block alone. Every layout is a whole run of the flow, and no ECO or
metal-change script exists for any block. The imb_rec area includes the
macro (150,102 um2). Its read
data ``o_rd_data`` settles 0.27 ns before its budget at the slow corner,
with 6.47 ns from ``A_CLK`` to ``A_DOUT`` and the clock of the macro 0.15 ns
ahead of the reference flop.

Hold repair adds 10,910 delay cells (178,156 um2, about 9 % of the
area of the signed-off blocks). They sit on flop-to-flop paths inside the
blocks and on the shallow paths from inputs to flops, because every hold
check adds the full 0.25 ns uncertainty and the hold contract between blocks
puts all of it on the input side. The propagated clocks of a layout already
give the skew inside a block, so a smaller hold uncertainty inside the
blocks, with the skew between blocks paid once at the ports, would remove
most of these cells. This tree keeps 0.25 ns for both checks.

Units without a signed-off layout
---------------------------------

One block is not signed off. It is on the known-issues list of the
README with its best figures.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Block
     - State
   * - imb_regs
     - Routed with 0 DRC and no unrouted net on tree 176e2bc (45,242 cells,
       616,446 um2 with 5,112 hold cells of 83,477 um2, die 1,168.3 um,
       49 %, 258 min on 3 cores). Against the constraints of this tree it
       has setup slack +0.025 / +0.609 ns and hold slack +0.342 /
       -0.010 ns, so it misses fast-corner hold by 10 ps. The path is the
       feedback of the recorder arm flop ``u_rec_host.rec_arm_r`` through
       two gates to its own D pin. Hold repair left it, because a delay
       cell on that D pin did not fit the setup room of ``i_evt[20]``,
       which ends the longest chain of the chip. Its run had the earlier
       budgets, under which the same pin also missed hold by 0.066 ns from
       ``i_evt[20]`` and ``o_prot_cfg[4]`` missed setup by 0.060 ns. The
       budgets of this tree (``o_prot_cfg`` 1.0 ns, a hold contract of
       0.3 ns on the recorder events) clear both of those on the finished
       layout, and a new layout with them would let hold repair pad the
       D pin. That layout has not been run. A layout of imb_regs with the
       constraints before the unit budgets missed slow-corner setup by
       14 ps.

