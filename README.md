# Imabari-PCS

Imabari-PCS is the converter-control fast path of one three-level NPC
PV-STATCOM power stage, written in SystemVerilog for IHP SG13G2 at one 80 MHz
clock. Twelve sigma-delta bitstreams come in, one control tick is computed at
every carrier apex, and twelve interlocked gate signals go out. The control
arithmetic runs on four time-multiplexed 32x18 multiply-accumulate engines
and one iterative CORDIC, each on a fixed schedule.

```
 i_sd_clk, i_sd_data[11:0]                 APB4 host port, o_irq
        |                                          |
   +----v-----+  frame F   +-----------------------v------------------+
   | imb_sdm  |----------->| imb_regs  banks, commit at apex, status   |
   | 12 sinc3 |            | imb_rec   recorder ring in the SRAM macro |
   +--+----+--+            +-----------------------+------------------+
      |    | bits                                  | active banks
      |  +-v----------------+  +-------------------v------------------------+
      |  | imb_prot         |  | imb_ctrl                                    |
      |  | 8 sinc2, window  |  |  imb_sync -> imb_cc -> imb_mod   imb_outer  |
      |  | comparators, DC, |  |  (engine)   (engine)  (engine)   (engine)   |
      |  | desat, trip bus, |  |       \_____ imb_cordic (slots) _____/       |
      |  | fault latch      |  +-------------------+------------------------+
      |  +--+-----------^---+                      | shadow request
   +--v-----+-+         | sequencer, supervisor,   |
   | imb_seq  |---------+ interlock and sdm faults |
   | latency, |<-------------------------------------+
   | watchdog |  shadow load (suppressed on overrun)
   +----+-----+     |  gate block from imb_prot
   +----v-----------v-----------------------+
   | imb_pwm  carrier, NPC sequencer,        |---> o_gate[11:0], o_sync
   | dead time, interlock, trip order        |<--- i_sync
   +-----------------------------------------+
   i_desat[5:0], i_trip_n ---> imb_prot ---> o_trip
```

## Features

- Twelve time-multiplexed sinc3 decimators with run-time OSR of 32 to 256, a
  window centred on the carrier apex, the 1/R^3 normalisation carried with
  every frame, auto offset, saturation, stuck-channel and missing-clock
  flags, and a jitter-tolerant bit queue.
- Protection: eight sinc2 filters on the current and half-link channels,
  window comparators with hysteresis and blanking, DC over- and
  undervoltage, six deglitched desat inputs, a trip bus with a settling time
  after a clear, and a fault latch with fixed priority. The outer gates are
  off three clocks after a source asserts.
- Grid synchronisation: DSOGI sequence separation, SRF-PLL with frequency
  clamp, anti-windup, phase-jump and loss-of-sync flags, and sin/cos
  predicted one tick ahead.
- Dual-sequence dq current control with DDSRF decoupling, omega L
  decoupling, grid-voltage feedforward, capacitor-current active damping and
  back-calculation anti-windup against the vector that the modulator
  applied. The positive-sequence references are made feasible before the PI,
  between the apex and the sample: their steady-state voltage is formed on
  the source voltage seen through a programmable grid impedance, and where
  it exceeds what the link of the previous tick can give, they are cut
  radially to the nearest achievable current and bounded by the current
  limit. The cut is reported to the outer loop, the status and the
  recorder, and its steady-state voltage is exported as the anchor of the
  vector limit. Integrators are preset while the gates are off, and a
  change of the feedforward gain does not step the applied voltage.
- Outer loop every fourth tick: DC-link voltage PI, reactive current by
  set-point or voltage droop, a ride-through supervisor (NORMAL, SAG,
  RECOVERY, TRIP) with a reactive-current curve and a voltage-time envelope,
  negative-sequence injection, and a current limit on |I+| + |I-| with
  reactive priority and an import floor for the DC link. The DC-link
  integrator runs at an eighth of its gain in SAG and RECOVERY, it and the
  recovery ramp hold in the direction of a cut, and the integrator is not
  clamped in the outer tick in which a reference steps before the cut of
  imb_cc has seen it.
- Modulation: inverse Park of both sequences, a vector limit against the
  whole link that serves the negative sequence and the damping term first
  and moves the positive vector towards the anchor of imb_cc, min-max zero
  sequence, neutral-point balancing and a zero-sequence clamp
  that keeps every phase inside its half-link.
- Centre-aligned PWM at 8 kHz with double update, per-leg NPC sequencer,
  programmable dead time, minimum-pulse elimination, carrier sync, a final
  interlock and a reset that keeps the turn-off order.
- Tick sequencer with a latency check on every tick (limit register, reset
  and maximum 480 clocks),
  overrun suppression and a watchdog.
- APB4 register block with a registered read address and read data (one
  wait state on every read), double-buffered
  coefficient banks committed at an apex, sticky status with an interrupt
  enable per bit, and a fault recorder of 512 ticks of four selectable
  16-bit signals in the SRAM macro (the channels as normalised, before
  offset and gain). The C header `sw/imb_regs.h` is
  generated by `sw/gen_header.py`.

The documents in `doc/` are the specification, listed in `doc/index.rst`.
Start with `doc/interface.rst`. The testbench and its speed are described in
`doc/testbench.rst`, the models in `doc/model.rst`, the gains in
`doc/tuning.rst`, and synthesis and layout in `doc/implementation.rst`.

## Running

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
yices, eqy, Python 3 with NumPy and SciPy, and for synthesis an IHP SG13G2
PDK in `$PDK_ROOT`. The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/imb_top.f` |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make test` | Every run of every test under `dv/tests/` as its own job, with the known-issues list applied |
| `make test-NAME` | One test |
| `make coverage` | Line, branch and cover-point counts of the last `make test` built with `COV=1` against the targets |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make mutants` | The mutant table, each row against the test that owns its file (a unit test, or top_prot_sources for imb_top) |
| `make report` | The reported, not required, sag cases (outside CI) |
| `make synth`, `make synth-eng` | Synthesis and slow-corner timing of the chip, or of the engine and CORDIC alone |
| `make netlist-x`, `make netlist-top` | The synthesized netlist in Icarus from X, and through a pins-only test (outside CI) |
| `make pnr` | Layout unit by unit with the OpenROAD flow scripts and the check of each layout (outside CI) |

## Results

Each figure names the make target that measured it, and every target is
a figure or bound of the specification. Unless a row says otherwise, the
figures come from one run of `.ci/run` on a clean clone of tree 6c4d32c
with an empty `HOME` on an 8-core machine, which ran beside up to six unit
layouts at a load of 14 to 22, and the tests on the known-issues list ran
in it. After that run only documents and two entries of
`syn/orfs/unit.sdc` that equal the default budgets changed. The reported sag cases, the
synthesis rows and rows marked otherwise come from other
runs, which are named where they are given.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Mismatches against the integer model, three random runs of 1,500 ticks through the control-datapath harness, with random sags, infeasible references, `k_ff` commits, gate enables and every supervisor transition | 0 | 0 | `make test-ctrl_random` |
| Mismatches against the integer model, 400-tick profile of the whole chip (1,453 ticks logged) | 0 | 0 | `make test-top_profile` |
| Frame strobe to shadow load, every tick | at most 456 clocks (480 less the 5 % margin of the specification) | 398 clocks | `make test-ctrl_random`, `make test-top_profile` |
| Current-step overshoot above the reference at SCR 6 with the design's own delay | at most 5 % of the step | -0.27 % (1.07 % above the final value) | `make test-top_overshoot` |
| Balanced-sag matrix (table below) | every case at SCR 6 or higher with 0.5 pu or more retained rides through | the four required cases ride through | `make test-top_sag` |
| Unbalanced sags with a phase jump at SCR 6, K_NEG 0: phase a 0.3 pu and b 0.7 pu with 30 degrees, phase a 0.1 pu with 25 degrees, held 150 ms | no trip or loss of sync, peak phase current within 1.1 IMAX from two cycles after the onset, `\|I-\|` at most 0.08 pu at 40 ms and 0.04 pu at 100 ms | both ride through: peak 0.88 and 0.86 pu in the sag, `\|I-\|` 0.034 and 0.048 pu at 40 ms, 0.016 and 0.016 pu at 100 ms | `make test-top_jump_a3b7_k0`, `make test-top_jump_a1_k0` |
| The same sags with K_NEG 2.5 | no trip or loss of sync, peak phase current within 1.1 IMAX | both ride through: peak 0.99 and 0.91 pu in the sag, 0.59 and 0.60 pu after it | `make test-top_jump_a3b7_kneg`, `make test-top_jump_a1_kneg` |
| Voltage droop at SCR 6, source stepped from 1.0 to 1.05 pu and back | change of iq+ within 10 % of K_DROOP times the change of `\|V+\|` | 1.17 % off up, 0.41 % off down, no trip | `make test-top_droop` |
| Gate enable on a live 1.0 pu grid | peak grid current at most 0.1 pu in 20 ms | 0.044 pu | `make test-top_start_live` |
| Restart after a host trip with the link lifted past the PV open-circuit voltage | peak grid current at most 0.1 pu above the largest reference of imb_outer in 20 ms, link within 2 % of its reference from tick 189 (six time constants of the crossover of the reset gains, doc/testbench.rst), no trip | peak 0.007 pu below that reference, link within 2 % from tick 143, no trip | `make test-top_restart_voc` |
| Commit of `k_ff` 0.5 to 1.0 and back while exporting 1 pu | grid current within 0.05 pu of its reference | 0.016 pu before, 0.015 and 0.012 pu after the two commits | `make test-top_kff_commit` |
| Night start on the bare capacitor, Q_REF -0.5 pu | link within 2 % of its reference from tick 990 | from tick 905, no trip | `make test-top_start_bare` |
| Night run on the bare capacitor at full capacitive droop, 1 s | link within 5 % of its reference, no trip | within 2.68 %, no trip | `make test-top_cut_night` |
| Start at zero reference on a link near the grid peak | peak grid current within the current of the rule plus 0.1 pu (0.140 pu, the rule without a damping allowance) | 0.123 pu | `make test-top_cut_start` |
| Unbalanced sag at the feasible limit on host references, then recovery | `\|I-\|` at most 0.08 pu at 40 ms and 0.04 pu at 100 ms after the sag, no trip | 0.022 and 0.013 pu, no trip | `make test-top_nseq_recover` |
| Overmodulation on a sagging link, then recovery | cut and vector limit clear within 990 ticks, grid current within 0.05 pu of the references 40 ticks later | clear in 272 ticks, 0.031 pu | `make test-top_overmod_sag` |
| Link after IMAX returns from 0.3 to 1.0 pu near the PV open-circuit voltage | within 2 % of its reference from tick 990 | from tick 98 | `make test-top_outer_windup` |
| Sag on the bare capacitor with recovery | no trip, link within 2 % from tick 990 | from tick 460, no trip | `make test-top_sag_bare` |
| Single-phase sag from 1 pu export at SCR 6 | no cut flag in the first 20 ms, peak grid current within 1.1 IMAX from two cycles after the onset | no cut flag, peak 1.057 pu | `make test-top_cut_sag1ph` |
| Sag recovery with a 20 degree jump | no tick of the radial backstop | none in the sag or after the return | `make test-top_cut_jump20` |
| Q_REF -1.0 pu on an overmodulated, sagging link, then Q_REF 0 with the PV source restored | link moves towards its reference | from 994.2 V to 1,125.9 V in 400 ticks (reference 1,126.8 V) | `make test-top_outer_overmod` |
| Return from a single-phase sag to 0.2 pu at SCR 6 with a capacitive recovery reference | no tick in which the cut turns the reference absorbing | none in the 127 capacitive ticks | `make test-top_recover_1ph` |
| Feasible-reference cases: holds with Z_g of the grid, at 0 and at twice the grid, a commit of Z_g alone, the high grid, windup, export in an unbalanced sag | bounds of doc/testbench.rst | fail (Known issues), from tick 80 on up to 0.490, 0.520, 0.612, 0.496 and 0.399 pu from the current of the rule, the windup release at most 78 % of the step, 0.023 pu of 100 Hz in the export | `make test-top_cut_hold`, `make test-top_cut_scr3_zg0`, `make test-top_cut_zg_twice`, `make test-top_cut_zg_commit`, `make test-top_cut_highgrid`, `make test-top_windup`, `make test-top_export_unbal` |
| Ride-through, limit and start cases on the floating-point model of the whole control law | every required case | fail (Known issues), 27 of 37 required cases pass | `make test-model_ride` |
| Source to every outer gate low, every fault source | at most 16 clocks | 3 clocks (13 from the desat and trip pins with a deglitch of 8) | `make test-top_prot_sources` |
| Calibration of channels 0 to 8 at OSR 128, 200, 32 and 256, and a recorder triggered by the supervisor in a sag | every bit as doc/sync.rst and doc/cc.rst, trigger record at the first apex out of NORMAL | 0 of 5,983 calibrated values differ, the trigger record holds the first SAG tick, 0 of 512 records differ | `make test-top_meas` |
| PLL frequency clamp, window comparator with hysteresis and blanking | omega within 1e-4 pu of a 53.5 Hz grid from tick 2,000, held at the clamp bound beyond it, comparator as doc/prot.rst | 3.3e-8 pu, integrator held in all 2,600 clamped ticks, loss of sync in tick 1,729 as the rule, 6,324 comparator values as its model | `make test-top_meas` |
| Programmed dead time (1, 37 and 255 clocks) and minimum pulse at the pins | pins as doc/pwm.rst in every clock, shortest dead time equal to the programmed one | 1,055,004 clocks judged in each of two runs with no mismatch, shortest dead time as programmed | `make test-top_gate_time` |
| Carrier sync of one stage to a testbench master | every half within T_HALF plus or minus `SYNC_LIMIT`, follower valley on the master valley after each offset | largest correction 6 clocks with a limit of 6, on the master valley after every offset | `make test-top_gate_sync` |
| Carrier sync of two chained stages, 100 clocks apart | locked within `\|e\| / 2M + 3` periods (doc/pwm.rst), no half changed by more than M | locked after 8 periods (bound 9), halves of 5,000 to 5,008 clocks with M of 8 | `make test-top_dual_sync` |
| APB timing, wait states and resets in mid-transfer at the pins | every clock as the APB timing of doc/interface.rst | 2,257 transfers and 40 resets in mid-transfer in each of two runs, no error | `make test-top_apb` |
| Recorder data reads at the pins: plain reads, reads set up in a record write clock, reads held over a reset | one wait clock, two after a record write, the second clock after a reset, each word the record of the apex log, `o_prdata` 0 outside completing clocks | 114 plain reads, 18 in a record write clock and 3 across a reset, 0 errors in 295,856 judged clocks | `make test-top_rec_read` |
| Recorder codes 11, 10 and 0 with every channel driven, 16 records | each slot bits 27:12 of its channel normalised, from the testbench's own sinc3 | 64 of 64 slots equal | `make test-top_rec_spare` |
| Loss of sync forced by the sync bank with `GATE_EN` 0, then from reset with `GATE_EN` 1 | `FLT_LOS` latched, `FIRST_FAULT` 12 and `o_trip` high within 20 ticks in both | both latch in tick 10 | `make test-top_prot_los` |
| T_HALF 512 at OSR 32 for 40 ticks | a late overrun in every tick, the overrun trip alone, no assertion failure | 40 of 40 ticks late, `PROT_LATCHED` 0x0400 alone, no assertion failure | `make test-top_osr_t512` |
| Every documented register and the register header against the register tables | no difference | 213 reset values, 15,908 probes of mask and access type on 215 words and 79 committed words match, 0 of 1,429 header macros disagree | `make test-top_regmap` |
| RTL line and branch coverage over every run of `make test` | at least 90 % each | 99.3 % of lines (1,751 of 1,763) and 97.3 % of branches (1,000 of 1,028), without the reported cases of `make report` | `make coverage` |
| Cover points of the test plan | every point hit or excluded with a reason | all 82 points hit | `make coverage` |
| Formal proofs: gate interlock, no forbidden state at the pins, trip bound of imb_prot and imb_pwm, shadow atomicity, bank commit, no silent overrun, every gate low after 256 reset clocks | proved | 7 of 7 proved, by abc pdr (unbounded) or, for the bank commit and the reset from any state, by k-induction at depth 4. The overrun proof of imb_seq takes under one CPU-second with a proved lemma on its tick age | `make formal` |
| Mutants killed or proved equivalent | 30, every survivor killed by a new test or proved equivalent, at most two waived | Of 64 rows, 46 killed, 4 proved equivalent (M01, M03 and M29 by eqy, M55 by equal netlists), M34 and M44 shown equivalent from reset on a cut of their module only, M47 waived (equivalent by its logic, but the eqy run over the whole of imb_cc did not finish) and 11 gone (M09, M16, M41, M42, M48, M53 and M54, whose lines no longer exist, and M31 and M56 to M58, which do not build) | `make mutants` |
| Whole chip, worst setup slack at the slow corner, 80 MHz, before placement (one run on tree c151cb8, whose RTL is that of this tree) | 0 ns or more | +1.111 ns (write control of the imb_mod engine to its register file), no path from an input port to an output port | `make synth` |
| Whole chip size and multipliers (area per unit in doc/implementation.rst) | least area, four 32x18 multipliers | 123,732 cells, 1.966 mm2 with the recorder macro (tree c151cb8), exactly four multipliers, one in each engine | `make synth` |
| Synthesized netlist of tree c151cb8 started from X in Icarus, and the pins-only host-trip test on it | every control output known after reset, test passes | every control output known from clock 254 after reset, host-trip test passes after 20,378 clocks | `make netlist-x`, `make netlist-top` |
| Layout of each unit with the port budgets of `syn/orfs/unit.sdc`, slow and fast corners, 80 MHz (doc/implementation.rst) | every net routed, no router DRC violation, no negative setup or hold slack | imb_sdm, imb_prot, imb_pwm, imb_seq, imb_rec with the macro, imb_cordic, imb_sync, imb_outer, imb_mod and imb_cc meet every target against the budgets of this tree, the least setup slack +0.074 ns (imb_mod, slow) and the least hold slack +0.004 ns (imb_outer, fast). imb_regs is routed clean and misses fast-corner hold by 10 ps on one internal path. (Known issues). Hold repair adds 10,910 delay cells of 178,156 um2 to the signed-off blocks | `make pnr` |
| `make test` and `.ci/run` on 8 cores | at most 10 and 30 minutes | `make test` 49 minutes 49 seconds, `.ci/run` 68 minutes 25 seconds, both beside up to six unit layouts (Known issues) | `.ci/run` |
| `.ci/run` CPU time | well within 120 minutes on a 2-core machine | `make test` took 198.1 CPU-minutes of user and system time (154.4 in 170 runs, 30.0 in builds and 13.8 in checks, longest run `top_cut_night` at 829 CPU-seconds) beside up to six unit layouts, where the CPU time of the same runs is about twice that of a run at a low load. The CPU time of coverage, formal and mutants was not measured in this run. `make test` alone split over two cores comes to about 99 minutes at this load, within 120 but not well within (Known issues). Both are estimates from the CPU time, not runs on two cores | `.ci/run` |

Balanced-sag matrix, sag of 110 ms from a locked start, one job per case.
The four required cases run in CI (`make test-top_sag`), the five reported
cases under `make report`, outside CI. The peak is the instantaneous peak of
the grid current, which passes the fundamental limit IMAX of 1.0 pu in the
deep sags.

| SCR | Retained | Rides through | Peak grid current | Lowest link | Supervisor states | Make target |
| --- | --- | --- | --- | --- | --- | --- |
| 3 | 0.8 pu | yes | 0.687 pu | 1,110.3 V | NORMAL, SAG, RECOVERY | `make report` |
| 3 | 0.5 pu | yes | 1.004 pu | 1,059.2 V | NORMAL, SAG, RECOVERY | `make report` |
| 3 | 0.2 pu | yes | 1.211 pu | 1,115.7 V | NORMAL, SAG, RECOVERY | `make report` |
| 6 | 0.8 pu | yes | 0.701 pu | 1,108.5 V | NORMAL, SAG, RECOVERY | `make test-top_sag` |
| 6 | 0.5 pu | yes | 1.047 pu | 983.0 V | NORMAL, SAG, RECOVERY | `make test-top_sag` |
| 6 | 0.2 pu | yes | 1.183 pu | 1,110.7 V | NORMAL, SAG, RECOVERY | `make report` |
| 12 | 0.8 pu | yes | 0.685 pu | 1,106.7 V | NORMAL, SAG, RECOVERY | `make test-top_sag` |
| 12 | 0.5 pu | yes | 1.044 pu | 1,061.7 V | NORMAL, SAG, RECOVERY | `make test-top_sag` |
| 12 | 0.2 pu | yes | 1.204 pu | 1,108.7 V | NORMAL, SAG, RECOVERY | `make report` |

The reported rows, and the table below, come from one plain run of
`make report` on a clean clone of tree 203bc5b (11.1 CPU-minutes), which
printed no miss of the matrix. Between that tree and 53e5a43 only tests,
testbench files and documents changed, and none of them touches the plant
or the sag cases.

Unbalanced sags with a phase jump at SCR 3, held 150 ms, reported and not
required (`make test-top_jump_scr3`, part of `make report`). The peak grid
current is taken from 40 ms after the onset to the end of the sag and from
40 ms after the return to the end of the run.

| Sag | K_NEG | Rides through | Peak in the sag | Peak after the sag | `\|I-\|` at 40 and 100 ms |
| --- | --- | --- | --- | --- | --- |
| Phase a 0.3 pu, b 0.7 pu, 30 degrees | 0 | yes | 0.821 pu | 0.642 pu | 0.033 and 0.016 pu |
| Phase a 0.3 pu, b 0.7 pu, 30 degrees | 2.5 | yes | 0.941 pu | 0.556 pu | not bounded |
| Phase a 0.1 pu, 25 degrees | 0 | yes | 0.797 pu | 0.638 pu | 0.037 and 0.014 pu |
| Phase a 0.1 pu, 25 degrees | 2.5 | yes | 0.985 pu | 0.607 pu | not bounded |

## Known issues

Failing tests stay in the suite and are listed in `dv/known_issues.txt`
with the checks that may miss and the reason. `make test` excuses a listed
test only when its runs pass and its check misses nothing but those checks
(doc/testbench.rst, Known issues). The block is not release
1.0. A release needs every feature to pass its top-level tests, every layout
to be clean, and no failing feature test, data corruption or hang on that
list. These items hold it back:

- Seven top-level tests of features fail: the five holds at the feasible
  limit (`top_cut_hold`, `top_cut_highgrid`, `top_cut_scr3_zg0`,
  `top_cut_zg_commit`, `top_cut_zg_twice`), the windup corner case of the
  requirements (`top_windup`) and the export in an unbalanced sag
  (`top_export_unbal`).
- The model tests `model_ride` (10 of 37 required cases) and `model_loop`
  fail.
- imb_regs has no signed-off layout. It misses fast-corner hold by 10 ps
  on the feedback of its recorder arm flop, whose delay cell did not fit
  the setup room at the end of the longest chain (doc/implementation.rst,
  Units without a signed-off layout). Ten of the eleven blocks are signed
  off. The port budgets assume a chip clock tree that keeps the skew between blocks within
  the 0.25 ns uncertainty, which no layout checks.

The items in detail, and the weaknesses found so far:

- The holds at the feasible limit fail. After the link steps down (or at a
  grid of 1.1 pu) the flowing current needs more voltage than the new link
  gives, and the limit towards the anchor of imb_cc leaves only the margin
  between VLIM' and VLIM+ to steer the current back out, so it moves along
  VLIM+ for hundreds of ticks. From hold tick 80 the current is up to
  0.49 pu (`top_cut_hold`), 0.40 pu (`top_cut_highgrid`), 0.52 pu
  (`top_cut_scr3_zg0`), 0.50 pu (`top_cut_zg_commit`) and 0.61 pu
  (`top_cut_zg_twice`) from the current of the rule, against 0.05 pu
  (0.1 pu at SCR 3). `python3 dv/scripts/rule_calc.py` gives the same
  current of the rule from the documents and the plant alone, and the plant
  search (`python3 -m imb_model.reach` in `dv/model`) holds the current
  within each bound by hold tick 14 at the latest, so the misses are the
  design's. On the floating-point model the holds still miss with the
  voltage limit removed altogether (0.075 pu in the hold), because the
  inputs of the cut and its lag share the cause, and no change of the limit
  that was tried passed a hold without failing another case
  (doc/tuning.rst).
- In `top_windup` the current reaches at most 78 % of the feasible step
  in the 120 ticks after the link is raised (bound: within 20 % after 40
  ticks), because the cut flag stays set through the release, and the lag
  of `k_cut_lag` alone would bring it within 20 % only at tick 102. After
  the zero reference the current moves away to -1.01 - 0.79j pu under the
  vector limit. The peak grid current stays within 1.1 IMAX from two cycles
  after the zero reference.
- In `top_export_unbal` the 100 Hz part of the reference in use is
  0.023 pu (bound 0.02), and the cut flag is set in 579 of 1,600 ticks
  (bound 90 %). The link ripple of the sag moves VLIM by about 0.1 pu at
  100 Hz against the 0.031 pu band of the link hold, and IMAX leaves only
  0.055 pu beyond the export, so the rule cannot keep the cut set at this
  operating point.
- `model_ride` fails on 10 of 37 required cases of the floating-point model
  (the holds above, `cut_start` at 0.147 against 0.140 pu, `cut_jump20`,
  `windup` and `export_unbal_outer`). The check of `cut_jump20` that the
  cut is set while the PLL settles cannot be met by the rule in this
  plant, because `|v+q|` stays far below the 0.34 pu that its review case
  assumed. In `model_loop` the 0.2 pu step touches the vector limit in 2
  ticks, so the test no longer measures the linear loop.
- VLIM' is built in three ways that differ from the first form of the
  voltage-limit change, each forced by a case that would fail otherwise
  (doc/design_review.rst, rows 47, 49 and 53): the negative-sequence share
  is the filtered `|v-dq|` of imb_sync, the damping share passes a one-gain
  low-pass, and the link hold is banded.
- The DC-link integrator runs at an eighth of its gain in SAG and RECOVERY
  (row 57), because the gains that settle the restart near the PV
  open-circuit voltage trip the sag on the bare capacitor otherwise. With
  these gains the phase margin of the loop on the bare capacitor is about
  34 degrees (doc/tuning.rst).
- `top_overmod_sag` releases when both the cut and the vector limit clear,
  as its floating-point case does (row 56).
- The anchor counts X_2 of `x_dec` against a filter voltage that already
  lies beyond L2, so it sits j X_2 u above the steady converter voltage.
  A corrected anchor did not help the holds on the floating-point model.
- The targets of the holds take the damping share from the plant's
  filtered damping bound over the judged window, which still carries the
  transient of the link step and moves the target by up to 0.038 pu.
- Hold repair adds delay cells of about 9 % of the area of the
  signed-off blocks, because every hold check adds the full 0.25 ns
  uncertainty and the hold contract between blocks puts it on the input
  side (doc/implementation.rst, Results).
- About 571 flops (4.0 %) could go without a change at the pins, among them
  257 frame words of imb_sdm and one shared divide helper for imb_cc and
  imb_outer (doc/implementation.rst, Flops that could go). None has been removed.
- `make test` took 49 minutes 49 seconds and `.ci/run` 68 minutes 25
  seconds in the last `.ci/run` on 8 cores, against the aims of 10 and 30
  minutes, beside up to six unit layouts, and its CPU time on two cores
  would not be well within the 120 minutes of CI. An earlier run beside two
  layouts took 10 minutes 1 second and 16 minutes 8 seconds, and
  the mutant row of imb_top now adds one whole-chip build of about 400
  CPU-seconds to `make mutants`.
- Mutant M47 is waived with its reason. M34 and M44 are shown equivalent
  from reset on a cut of their module only.
- Started from X, the inner gates become known only when the internal
  reset of imb_pwm ends (netlist row above), and imb_prot blocks the gates
  for 0.8 ms after a reset.
- T_HALF must be at least 6R + 415 for every shadow load to come before the
  next apex (doc/seq.rst). A change of `C_F` steps the damping term.
- `|Z_f + Z_g|` must lie between 1/16 and 5.6 pu. Outside that range the
  admittance of the cut saturates (doc/cc.rst), with RTL and model still
  equal.
- The minimum-pulse rule of doc/pwm.rst, read literally, makes a phase with
  compare 0 active for a whole half when the minimum exceeds the half
  period, while the same page says that such a half stays O. No test
  reaches that case.
- `FLT_LOS` is latched on a rise of loss of sync and does not refuse a
  clear (doc/prot.rst), so a host that clears it while the PLL is still
  out of sync and sets `GATE_EN` runs the stage with nothing latched until
  the PLL locks and loses sync again. `top_prot_los` prints that case and
  does not judge it.
- The interlock fault source cannot be reached from the pins and is tested
  by `make test-pwm` and `make test-prot` only.
