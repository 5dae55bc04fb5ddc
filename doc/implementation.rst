Implementation
==============

The chip is laid out with the OpenROAD flow scripts on IHP SG13G2 at the one
80 MHz clock. At 124,958 cells (``make synth``, table below) it is past the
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
about five minutes. The table below comes from one run on the tree with
the limit towards the anchor of imb_cc, the cut on the source voltage
between the apex and the sample, the outer clamp skip, the registered
read address of imb_regs and the DC-link gains that depend on the
supervisor state. The worst path runs from the write-control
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
     - 4,011
     - 53,747
   * - imb_eng in imb_sync
     - 15,910
     - 231,625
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
     - 7,200
     - 85,220
   * - imb_sync
     - 3,025
     - 41,784
   * - imb_cc
     - 3,500
     - 37,883
   * - imb_outer
     - 5,535
     - 72,554
   * - imb_mod
     - 4,363
     - 51,315
   * - imb_seq
     - 1,122
     - 17,334
   * - imb_regs
     - 27,366
     - 421,029
   * - imb_rec without the macro
     - 2,034
     - 21,608
   * - RM_IHPSG13_1P_512x64_c2_bm_bist
     - 1
     - 150,102
   * - imb_top glue
     - 251
     - 5,343
   * - Total
     - 124,958
     - 1,973,116

Against the table before it, only imb_outer and imb_regs changed. imb_outer
gained the select of the shifted integral gain in SAG and RECOVERY and came
out 166 um2 smaller, within the spread of ABC described below, and imb_regs
grew by 314 um2 for the new reset values of ``KP_DC`` and ``KI_TS_DC``.
Every other unit gave the same cells and area. The three registered negated
bank words of imb_cc (54 flops) came after this run and are not in the
table, nor is the normalisation of channel 11 in imb_sync (one table step
and one engine operand, no flop). Two runs of the script on the trees
before and after that step gave the same flops in imb_sync and its engine
(363 and 1,671), 387 um2 less in imb_sync, 6,780 um2 less in its engine and
7,167 um2 less in the chip. The step adds a table row and an operand and
removes nothing, so the drop is the spread of ABC described below and not a
saving.

Against the table before that (tree with the measured negative-sequence
current in the limit of imb_outer, same script) the chip shrank by about 18,100 um2
(0.9 %). imb_mod lost 25,900 um2: its engine register file went from 36 to
32 words because the tail of the schedule reuses scratch registers, and its
side logic lost the d priority, the grid-voltage floor and the import
reserve (-12,700 um2), while its root helper now also divides for the
segment towards the anchor. imb_cc grew by 4,700 um2 with the same 51
engine registers: 36 more multiply steps in the cut table that starts at
the apex, a second table, the divide of the admittance on the helper it
already had, and two flops that start the cut only after a frame. imb_outer
grew by 2,400 um2 for the outer-tick count, the ``ref_tick`` of the current
copy and the bank word ``REF_STEP``, and imb_regs by 500 um2 for the
registered read address (12 flops) and the new bank word, less the reserve
word of imb_mod. The chip total moves by a few thousand um2 between runs of
the same units (the imb_mod engine by 4,100 um2 between two runs with the
same imb_mod), because ABC maps the
whole chip at once. imb_regs is the largest unit because every
coefficient bank is held as a pending and an active copy. The helper of
imb_outer is idle while imb_cc uses its own, so one shared helper would
save about 90 flops and a 34-bit subtractor.

Flops that could go
~~~~~~~~~~~~~~~~~~~

The chip holds 13,958 flops. Each unit was synthesized alone with a generic
``synth -flatten`` and its flops grouped by register, and each candidate
below was checked against the rule that makes it safe. That rule was added
as a simulation-only assertion on a copy of the tree and held in
``ctrl_random``, ``top_profile``, ``top_osr``, ``top_watchdog``,
``top_commit_trip``, the second run of ``top_sag``, ``top_overmod_sag`` and
the unit tests of imb_sdm, imb_pwm, imb_seq, imb_sync, imb_mod and
imb_cordic. None of them has been removed, because every unit that holds
one has a layout, and together they come to about 571 flops (4.1 %).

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
     - 0.2 ns, 100
     - Hold is repaired with margin on every failing endpoint.
   * - ``CORNERS``
     - slow fast
     - slow is 1.08 V and 125 C, fast is 1.32 V and -40 C.

Timing constraints
------------------

Every block is laid out with ``syn/orfs/unit.sdc``. Its ports are timed
against a virtual clock ``unit_clk`` that stands for the flops of the
neighbouring blocks, and the two sides of every path between blocks add up
to the period. An output of a block has a budget, the latest time after the
late edge of ``unit_clk`` at which it may settle. The input that it drives
arrives at that budget plus an allowance of 0.5 ns for the glue of imb_top
and imb_ctrl (at most two gates, such as the CORDIC client select or the
``run`` qualifier) and the wires between blocks. A path from block A to
block B thus meets the period in the chip when A meets its output budget and
B meets its input delay in their own layouts.

The source latency of ``unit_clk`` bounds the clock insertion delay of every
block. It was measured with ``make cts`` on the smallest and the largest
trees, with placement parasitics, and rounded out:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Block
     - Slow corner
     - Fast corner
     - Latest and earliest sink
   * - imb_seq
     - 0.56 to 0.62 ns
     - 0.25 to 0.29 ns
     - flops
   * - imb_rec
     - 0.28 to 0.40 ns
     - 0.17 to 0.20 ns
     - the macro clock ``A_CLK`` is the earliest
   * - imb_regs
     - 1.09 to 1.46 ns
     - 0.65 to 0.99 ns
     - flops of the coefficient banks

A setup path from a port is launched at the late latency (1.60 ns) and one
to a port captured at the early latency (0.15 ns), and hold is checked the
other way round. OpenSTA gives a source latency one value for every corner,
so the hold checks at the slow corner assume the early edge of the fast
corner and the setup checks at the fast corner the late edge of the slow
corner. Both are pessimistic. The bounds assume that the chip's clock tree
reaches the clock pin of every block, and every glue flop, at the same
time, so that a neighbour's flop sees the clock between 0.15 and 1.60 ns
after the block's own clock pin.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Constraint
     - Value
     - Applies to
   * - Clock ``clk``
     - 12.5 ns
     - ``i_clk``
   * - Virtual clock ``unit_clk``
     - 12.5 ns, source latency 0.15 ns early and 1.60 ns late
     - Every port that is not a chip pin
   * - Clock uncertainty
     - 0.25 ns
     - ``clk`` and ``unit_clk``
   * - Output delay, maximum
     - 12.5 - 0.25 - budget - (1.60 - 0.15) ns, so 10.8 ns less the budget
     - Every output that is not a chip pin, on ``unit_clk``
   * - Output delay, minimum
     - 1.60 - 0.15 + 0.25 - 0.3 = 1.4 ns, so an output must not change
       before 0.3 ns after the early edge
     - Every output that is not a chip pin, on ``unit_clk``
   * - Input delay, maximum
     - budget of the driving output + 0.5 ns
     - Every input that is not a chip pin, on ``unit_clk``
   * - Input delay, minimum
     - 0.3 ns
     - Every input that is not a chip pin, on ``unit_clk``
   * - Input delay, maximum and minimum
     - 3.0 ns, 0.5 ns
     - APB inputs of imb_regs, on ``clk``, as in ``syn/imb_top.sdc``
   * - Output delay, maximum and minimum
     - 3.0 ns, 0 ns
     - ``o_pready``, ``o_prdata``, ``o_pslverr``, ``o_irq``, ``o_sd_clk``,
       ``o_sync``, ``o_trip`` and ``o_gate`` on ``clk``, as in
       ``syn/imb_top.sdc``. ``o_gate`` also drives imb_prot and keeps its
       budget on ``unit_clk`` as well
   * - Driving cell
     - ``sg13g2_buf_2``
     - Every input but ``i_clk``
   * - Load
     - 0.02 pF
     - Every output

The asynchronous pins of the chip (``i_rst_n``, ``i_sd_clk``, ``i_sd_data``,
``i_sync``, ``i_desat``, ``i_trip_n``) reach only the synchronizers of
imb_top, so every block sees them as outputs of a glue flop with the flop
budget.

An output that a flop drives has a budget of 0.8 ns, which leaves a block
with a tree of 1.46 ns about 0.9 ns from its clock pin to the port. The
table below lists every other budget. The budgets were taken from the
clock-to-port and port-to-port delays of each block in the hierarchical
netlist of ``make synth`` at the slow corner with ideal clocks, with a
margin for the wires inside the block, and a block that passes an input
through to an output gets at least the budget of that input plus its
allowance. An input in the table takes the budget of its driver.

.. list-table:: Budgets other than 0.8 ns, after the late edge of ``unit_clk``
   :header-rows: 1
   :widths: 17 27 9 47

   * - Block
     - Outputs
     - Budget
     - Driven by, and the inputs that take the budget
   * - imb_cc
     - ``o_done``, ``o_exp[7:6]`` (cut flags)
     - 1.6 ns
     - A compare after the flops. ``i_cc_done`` of imb_seq and imb_outer,
       ``i_cc_exp[7:6]`` of imb_mod and imb_outer
   * - imb_mod
     - ``o_shadow_req``, ``o_cmp_sat``
     - 1.6 ns
     - A decode after the flops. ``i_shadow_req`` of imb_seq, bit 5 of
       ``i_evt`` of imb_regs
   * - imb_sdm
     - ``o_bits``, ``o_bit_push``
     - 2.2 ns
     - Passed through from the pin synchronizers. ``i_bits``,
       ``i_bit_push`` of imb_prot
   * - imb_pwm
     - ``o_to_apex``
     - 2.2 ns
     - A subtractor after the flops. ``i_to_apex`` of imb_sdm
   * - imb_cc
     - ``o_exp[16:9]`` (cut tick)
     - 2.2 ns
     - The reference tick of imb_outer, passed through.
       ``i_cc_exp[16:9]`` of imb_mod and imb_outer
   * - imb_prot
     - ``o_tripped``
     - 2.0 ns
     - A decode after the flops. ``i_tripped`` of imb_outer, bit 10 of
       ``i_evt`` of imb_regs
   * - imb_seq
     - ``o_shadow_wr``
     - 2.4 ns
     - Follows ``i_apex``. ``i_shadow_wr`` of imb_pwm
   * - imb_rec
     - ``o_busy``
     - 2.4 ns
     - Follows ``i_apex``. ``i_rec_busy`` of imb_regs
   * - imb_prot
     - ``o_gate_block``
     - 3.2 ns
     - A decode after the flops, and the ``run`` qualifier of imb_top.
       ``i_trip`` of imb_pwm, ``i_run`` of imb_prot, imb_sync, imb_cc,
       imb_mod and imb_outer
   * - imb_pwm
     - ``o_apex_peak``
     - 3.2 ns
     - A compare after the flops. Not connected in imb_top
   * - imb_regs
     - ``o_rec_rd``
     - 3.4 ns
     - Decoded from the APB pins (3.0 ns after the ideal edge).
       ``i_rd`` of imb_rec
   * - imb_sync, imb_mod
     - ``o_cordic_*``
     - 3.5 ns
     - Operands selected from the engine registers. Every input of
       imb_cordic but ``i_start``, through the client select of imb_ctrl
   * - imb_prot
     - ``o_stat``
     - 5.5 ns
     - Follows the configuration inputs. ``i_prot_stat`` and
       ``i_glb_stat`` of imb_regs, ``i_obs`` of imb_rec
   * - imb_rec
     - ``o_rd_data``
     - 5.6 ns
     - The macro, 6.42 to 6.56 ns from ``A_CLK`` to ``A_DOUT`` at the slow
       corner after a clock insertion of about 0.3 ns. ``i_rec_data`` of
       imb_regs
   * - imb_prot
     - ``o_clear_refused_evt``
     - 6.2 ns
     - Follows the configuration and gate inputs. Bit 16 of ``i_evt`` of
       imb_regs
   * - imb_prot
     - ``o_fault_evt``
     - 7.1 ns
     - Follows the configuration, gate and fault inputs. ``i_fault_evt`` of
       imb_rec, bit 15 of ``i_evt`` of imb_regs
   * - imb_rec
     - ``o_trigger_evt``, ``o_done_evt``
     - 10.2 ns
     - Follow ``i_fault_evt``. Bits 20 and 19 of ``i_evt`` of imb_regs

Three chains cross more than two blocks in one clock and set the largest
budgets. The recorder read runs from the macro through the read multiplexer
of imb_regs to ``o_prdata``: the port of imb_rec settles by 7.2 ns after the
ideal edge, and imb_regs has 1.55 ns from its input to the chip pin, whose
output delay leaves 9.25 ns. A fault runs from the configuration flops of
imb_regs through imb_prot (``o_fault_evt``) and imb_rec (``o_done_evt``)
into the event flops of imb_regs. The ``run`` qualifier runs from
``o_gate_block`` of imb_prot through imb_top into every engine block.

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
     - Unit of imb_top, the largest (26,844 cells in ``make synth``).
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
PASS or FAIL.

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
  how many such lines it read).
- A figure is missing, given twice or cannot be read as a number.
- A ``result`` line carries a key that the check does not know.
- The slack is about 1e30, which OpenSTA reports when no path is
  constrained.

Results
-------

The flow is the installed OpenROAD flow scripts with OpenROAD 26Q2 and
Yosys 0.69, the same for every run. Cells exclude fill and decap cells and
include tie and hold-buffer cells. RTL is the commit of the tree that was
laid out, as written to ``commit.txt`` by ``pnr.sh``.

.. list-table::
   :header-rows: 1
   :widths: 8 7 13 6 7 7 5 4 4 11 11 7

   * - Block
     - RTL
     - Target
     - Cells
     - Area (um2)
     - Die (um)
     - Util.
     - DRC
     - Unrouted
     - Setup slack slow / fast (ns)
     - Hold slack slow / fast (ns)
     - Flow time
   * - ``imb_cordic``
     - 083670b
     - ``make pnr PNR_UNITS=imb_cordic``
     - 10,902
     - 111,827
     - 520.0 x 520.0
     - 49 %
     - 0
     - 0
     - +2.972 / +7.666
     - +0.361 / +0.130
     - 47 min on 3 cores
   * - ``imb_prot``
     - 9f23549
     - ``make pnr PNR_UNITS=imb_prot``
     - 8,936
     - 96,766
     - 468.5 x 468.5
     - 53 %
     - 0
     - 0
     - +0.503 / +3.997
     - +0.321 / +0.142
     - 56 min on 3 cores
   * - ``imb_sdm``
     - 083670b
     - ``make pnr PNR_UNITS=imb_sdm``
     - 13,393
     - 181,208
     - 585.3 x 585.3
     - 62 %
     - 0
     - 0
     - +1.664 / +5.576
     - +0.427 / +0.127
     - 44 min on 3 cores
   * - ``imb_seq``
     - 9f23549
     - ``make pnr PNR_UNITS=imb_seq``
     - 2,286
     - 30,039
     - 249.9 x 249.9
     - 70 %
     - 0
     - 0
     - +5.132 / +5.986
     - +0.254 / +0.141
     - 20 min on 3 cores
   * - ``imb_pwm``
     - 7922016
     - ``make pnr PNR_UNITS=imb_pwm``
     - 7,080
     - 83,497
     - 429.8 x 429.8
     - 56 %
     - 0
     - 0
     - +3.091 / +6.828
     - +0.220 / +0.133
     - 129 min on 3 cores
   * - ``imb_rec``
     - 03eafee
     - ``make pnr PNR_UNITS=imb_rec``
     - 5,062
     - 194,446
     - 900.0 x 400.0
     - 64 %
     - 0
     - 0
     - +2.114 / +4.720
     - +0.150 / +0.194
     - 40 min on 2 cores
   * - ``imb_sync``
     - 215ffe4
     - ``make pnr PNR_UNITS=imb_sync``
     - 29,148
     - 353,367
     - 941.6 x 941.6
     - 44 %
     - 0
     - 0
     - +1.086 / +6.028
     - +0.473 / +0.152
     - 90 min on 3 cores
   * - ``imb_mod``
     - a9eacbb
     - ``make pnr PNR_UNITS=imb_mod``
     - 27,164
     - 314,916
     - 911.6 x 911.6
     - 42 %
     - 0
     - 0
     - +0.314 / +5.569
     - +0.625 / +0.111
     - 52 min on 4 cores
   * - ``imb_outer``
     - 14b0a4a
     - ``make pnr PNR_UNITS=imb_outer``
     - 25,160
     - 283,596
     - 850.6 x 850.6
     - 43 %
     - 0
     - 0
     - +1.015 / +6.131
     - +0.638 / +0.117
     - 35 min on 4 cores
   * - ``imb_cc``
     - 14b0a4a
     - ``make pnr PNR_UNITS=imb_cc``
     - 36,045
     - 418,303
     - 1,100.9 x 1,100.9
     - 37 %
     - 0
     - 0
     - -0.056 / +5.562
     - +0.319 / +0.122
     - 52 min on 4 cores
   * - ``imb_regs``
     - 5ae51d4
     - ``make pnr PNR_UNITS=imb_regs``
     - 45,989
     - 619,913
     - 1,180.0 x 1,180.0
     - 48 %
     - 0
     - 0
     - +0.742 / +4.032
     - +0.350 / +0.068
     - 145 min on 3 cores

The imb_sync row is of the tree before the normalisation of channel 11
(step 54 of its table and the ``A_EXT`` operand 10), so imb_sync has to be
laid out again. Its first two runs failed in the detailed router: 26,242 violations
after the first pass at the common density of 0.60, and 23,294 at 0.42,
nearly all Metal2 shorts and spacing violations, while the global router
had put less than 5 % of its demand on Metal4 and Metal5. The platform's
global-route script sets a layer adjustment of 0.05 on every layer and
overrides ``ROUTING_LAYER_ADJUSTMENT``, so the 0.30 of the engine units did
not apply. With the script left out (``FASTROUTE_TCL`` empty, as for
imb_rec) the detailed router went from 18,323 violations after its first
pass to 0 after its sixth.

The imb_outer row is of the final imb_outer, with the shifted integral gain
in SAG and RECOVERY. Its run of tree 9ed91f2, before that change, was clean
as well (setup +0.498 ns slow, hold +0.115 ns fast). A first run of the
final unit stopped in the detailed router when the disk of the machine
filled up, and the row is of the second.

The imb_mod row is of the final imb_mod, with the limit towards the anchor.
Since its commit imb_mod has not changed. Its layout before the rewrite
(tree 215ffe4, 29,142 cells) had +0.279 ns of slow setup slack, so the
rewrite, 2,000 cells smaller, gained a little.

The first imb_regs run that routed clean (tree 215ffe4) missed setup at the
slow corner by 14 ps on the path from the input port ``i_paddr[2]`` (3.0 ns
of input delay) through nine placement buffers across the die to the read
multiplexer and into the registered read data, with five hold-repair delay
cells on the same path. The read address is now registered in every clock
and the read data selected from it in the first access clock, so a
register read has one wait state (doc/interface.rst), and the row above is
of that RTL. Since its commit the outer bank has gained ``REF_STEP`` and the
mod bank has lost ``RESERVE``, so imb_regs of the final tree holds the same
number of bank words with other reset values and write masks. That block
has not been laid out again.

The imb_cc row misses slow setup, so imb_cc is not signed off (below). The
first imb_cc run of the final unit (tree d28f831, 35,771 cells) routed
clean but missed setup at the slow corner by 19 ps, on the path from the bank
port ``i_coef`` (3.0 ns of input delay) through the negation of the grid
reactance, the operand select and four hold-repair delay cells into the
B-operand register of the engine. The negated resistance, grid resistance
and grid reactance are now registered (54 flops). The bank words change only
at an apex and the cut reads them from its step 9, so the values are the
same one clock later, and an assertion checks it. The second run (the row
above) routed clean as well and misses by 56 ps on a path of the same kind,
from the imb_sync export port ``i_sync_exp`` (3.0 ns of input delay) through
a negation and the operand select and two hold-repair delay cells into the
same B-operand register.

Commit 03eafee of the imb_rec run is not in the history of this tree. The
run had the 1,173 unit pins of the imb_rec of this tree, with its thirty
observation words. The imb_rec row was judged by the check as described
above, run again by hand on the finished run folder because the warning and DRC-report rules
were added after the run started. The run counted 227 of 346 pins on tracks,
because its script still left the two clock pins out, but its origin and
blockages are the same as above. The imb_rec area includes the macro
(150,102 um2), and its timing reads 80 SPEF lines on the 20 antenna diodes
that the final netlist leaves out. The five other rows were judged by the
check of their time, which lacked the warning, error, DRC-report,
clock-period and unconstrained-slack rules. The imb_pwm row comes from an
earlier tree. Since then imb_pwm has changed only in code under the formal
defines, and the layout configuration only in the imb_rec part, so the
synthesized unit is the same.

Units without a signed-off layout
---------------------------------

Two blocks of the final tree are not signed off. The known issues of the
README list them.

- imb_cc misses setup at the slow corner after two runs, by 19 ps on the
  first (tree d28f831) and by 56 ps on the second (tree 14b0a4a). Every
  other check of both runs passes. The cause is the same in both: operands
  that come from a port of the unit with 3.0 ns of input delay (the
  coefficient bank, the exports of imb_sync) are negated or rounded and
  selected in the clock in which they enter the B-operand register of the
  engine, and the hold repair puts delay cells on the same paths. The fix
  is to register every B operand that is formed from a port, as was done
  for the three bank words, at about 18 flops per operand. The earlier
  imb_cc runs (trees bf413dd and 77ea15c) were stopped in the detailed
  router.
- imb_regs of the final tree has not been laid out again. Since its clean
  run (tree 5ae51d4) the reset values of ``KP_DC`` and ``KI_TS_DC`` and the
  reset values and write masks of the last bank-word change have changed,
  and one status field was renamed, so it holds the same registers with
  other constants. Its run of the final tree was stopped to free a slot for
  imb_mod, and no slot was free again in time for a run of about two hours.
