# Imabari-PCS

Imabari-PCS is the converter-control fast path of one three-level NPC
PV-STATCOM power stage, written in SystemVerilog for IHP SG13G2 at one 80 MHz
clock. Twelve sigma-delta bitstreams come in, one control tick is computed at
every carrier apex, and twelve interlocked gate signals go out. The control
arithmetic runs on time-multiplexed 32x18 multiply-accumulate engines and one
iterative CORDIC, each on a fixed schedule.

```
 i_sd_clk, i_sd_data[11:0]         APB4 host port, o_irq
        |                                  |
   +----v-----+  frame F   +---------------v-----------------+
   | imb_sdm  |----------->| imb_regs  (banks, commit at apex) |
   | 12 sinc3 |            +---------------+-----------------+
   +----+-----+                            | active banks
        |  F            +------------------v-------------------------+
        +-------------->| imb_ctrl                                    |
        |               |  imb_sync --> imb_cc --> imb_mod            |
   +----v-----+         |  (engine)     (engine)   (engine)           |
   | imb_seq  |<--done--|        \_____ imb_cordic (slots) _____/      |
   | latency, |         +------------------+-------------------------+
   | watchdog |  shadow request           |
   +----+-----+<--------------------------+
        | shadow load (suppressed on overrun)
   +----v-----------------------------------+
   | imb_pwm  carrier, NPC sequencer,        |---> o_gate[11:0], o_sync
   | dead time, interlock, trip order        |<--- i_sync
   +-----------------------------------------+
```

## Features

- Twelve time-multiplexed sinc3 decimators with run-time OSR of 32 to 256, a
  window centred on the carrier apex, the 1/R^3 normalisation carried with
  every frame, auto offset, saturation, stuck-channel and missing-clock flags,
  and a jitter-tolerant bit queue.
- Grid synchronisation: DSOGI sequence separation, SRF-PLL with frequency
  clamp, anti-windup, phase-jump and loss-of-sync flags, and sin/cos
  prediction one tick ahead.
- Positive-sequence dq current control with omega L decoupling, grid-voltage
  feedforward, capacitor-current active damping and anti-windup against the
  limit that the modulator applied. The integrators are held while the gates
  are off.
- Modulation: inverse Park of both sequences, vector limit against the whole
  DC link, min-max zero sequence, neutral-point balancing and a zero-sequence
  clamp that keeps every phase inside its half-link.
- Centre-aligned PWM at 8 kHz with double update, per-leg NPC sequencer,
  programmable dead time, minimum-pulse elimination, carrier sync, a final
  interlock and a reset that keeps the turn-off order.
- Tick sequencer with a latency check on every tick (limit 480 clocks),
  overrun suppression and a watchdog.
- APB4 register block with double-buffered coefficient banks committed at an
  apex, sticky status and an interrupt. The C header is `sw/imb_regs.h`.

The documents in `doc/` are the specification. Start with
`doc/interface.rst`.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `imb_top.f` file list |
| `dv/tb/` | Top-level testbench: APB host, modulator models, plant, gate monitor, tick logger |
| `dv/tests/` | One folder per test (`files.f`, `runs`, optional `test.py`) |
| `dv/model/` | Python reference model (`imb_model`): bit-exact integer model and floating-point loop model |
| `dv/mutants/` | Mutant table, draw and run scripts |
| `formal/` | SymbiYosys proofs |
| `syn/` | Elaboration check, synthesis scripts, SDC, layout configuration and the netlist-from-X check |
| `sw/` | Register header and its generator |
| `doc/` | Specification (reStructuredText) |

## Running

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with yices,
eqy, Python 3 with NumPy and SciPy, and an IHP SG13G2 PDK in `$PDK_ROOT` for
synthesis. The test command, which CI runs through `.ci/run`, is:

```
make lint elab test formal mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/imb_top.f` |
| `make elab` | Yosys elaboration of `imb_top`, fails on a latch, loop, undriven or multiply driven net |
| `make test` | Every test under `dv/tests/` in parallel, with the known-issues list applied |
| `make test-NAME` | One test |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make mutants` | The mutant table against the enabled unit tests |
| `make synth-eng` | Synthesis and timing of imb_eng and imb_cordic alone |
| `make synth` | Synthesis of the whole chip, timing at the slow corner, multiplier count (needs `$PDK_ROOT`) |
| `make pnr` | Full-size layout with the OpenROAD flow scripts (`$FLOW_HOME`), then the router, timing and netlist-from-X checks. Outside CI, it takes more than two hours on four cores |

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Mismatches against the integer model, three random runs of 1,500 ticks through the control-datapath harness | 0 | 0 | `make test-ctrl_random` |
| Mismatches against the integer model, 400-tick profile run of the whole chip (1,453 ticks logged, including PLL lock and an unbalanced sag with a 20 degree phase jump) | 0 | 0 | `make test-top_profile` |
| Frame strobe to shadow load latency, every tick | at most 480 clocks | 261 clocks | `make test-ctrl_random`, `make test-top_profile` |
| Current-step overshoot at SCR 6 with the design's own delay | at most 5 % | 0.59 % above the final value | `make test-top_overshoot` |
| Current-step overshoot at SCR 6, floating-point loop model with the reset gains | at most 5 % | 2.85 % | `make test-model_tuning` |
| Balanced-sag ride-through matrix | every case at SCR 6 or higher and 0.5 pu or more | not measured (imb_outer is not built) | none |
| Mutants killed or proved equivalent | 30, at most two waived | 28 killed, 1 proved equivalent by eqy, 1 waived | `make mutants` |
| Formal proofs: gate interlock, no forbidden state at the pins, trip bound, shadow atomicity, bank commit | proved | proved (pdr, unbounded; bank commit by k-induction at depth 4) | `make formal` |
| imb_eng worst setup slack, slow corner, 80 MHz, before placement | 0 ns or more | +2.917 ns (16,171 cells) | `make synth-eng` |
| imb_cordic worst setup slack, slow corner, 80 MHz, before placement | 0 ns or more | +1.301 ns (6,637 cells) | `make synth-eng` |
| Whole chip, worst setup slack, slow corner, 80 MHz, before placement | 0 ns or more | +2.228 ns (75,189 cells, 1.13 mm2) | `make synth` |
| 32x18 multipliers in the whole chip | four, one per engine | three, one per engine built (imb_sync, imb_cc, imb_mod), none elsewhere | `make synth` |
| Synthesized netlist from X in Icarus, control outputs known after reset | every control output known | known 255 clocks after the reset ends (4 and 300 clock resets) | `syn/netlist_x/run.sh` after `make synth` |
| Full-size layout, worst setup slack after global route, slow corner | 0 ns or more | -1.496 ns (APB read path), hold +0.200 ns at the fast corner | `make pnr` (stopped in detailed routing) |
| `make test` wall time on an 8-core machine, 28 tests | under 10 minutes | about 11 min 30 s beside a layout run on four of the cores (4 min 29 s for the first 26 tests) | `make test` |
| Whole CI run (`.ci/run`: lint, elab, test, formal, mutants) on a clean clone | under 30 minutes | 19 min 57 s beside a layout run on four of the cores | `.ci/run` |
| Whole-chip simulation speed, one Verilator run | | 100,000 to 147,000 clocks/s | `make test-top_profile` |
| Control-datapath harness speed | | 224,000 clocks/s | `make test-ctrl_random` |

## Known issues

Tests that fail stay in the suite and are listed in `dv/known_issues.txt`,
which `make test` reads. The list below holds the failing test, what is not
built yet, what is not measured and the weaknesses found so far.

- `top_windup` fails. After 100 ticks at the vector limit of imb_mod the
  d-axis grid current drifts to -0.5 pu while both current integrators are
  frozen as doc/cc.rst specifies, because the limit keeps the angle of the
  reference and nothing acts on the d-axis error. When the link is raised
  the limit stays applied for 120 ticks, and a zero reference needs 85 ticks
  to bring the error within 20 % (the test allows 40). The RTL matches the
  integer model on every tick, so the anti-windup method of the
  specification needs the fix (for example d-axis priority inside the
  limit). The requirement that anti-windup recovers cleanly from the limit
  is therefore not met yet.
- imb_prot is not built. `i_desat[5:0]` and `i_trip_n` are not connected, and
  the over-current comparators, DC over- and undervoltage, desat and the trip
  input do not exist. Until it is built, `o_trip` and the gate stage's trip
  input are driven by the sequencer fault (overrun or watchdog), the
  interlock error and a latched host trip. The imb_sdm fault outputs
  (`o_sat`, `o_stuck`, `o_clk_missing`) reach status and interrupt only. The
  rules it must follow, including the looped trip bus, are in
  `doc/prot.rst`. Design review rows 5, 7, 8 and 12 wait for it.
- imb_outer is not built. The current references come from the imb_cc bank,
  `i_outer_phase` of imb_ctrl has no reader, and there is no DC-link voltage
  loop, reactive power or droop, ride-through supervisor or current limit
  with reactive priority. The balanced-sag matrix is therefore not measured.
- The negative-sequence current controller is not built. Its steps,
  registers and bank words are reserved in imb_cc, and imb_cc exports zero
  negative-sequence references every tick.
- The fault recorder is not built. The recorder region, the prot region, the
  outer configuration region and the outer bank answer every access with
  PSLVERR. The RAM wrapper and its macro model exist but are not
  instantiated.
- `make coverage` does not exist yet.
- `make synth` fails its multiplier check: it finds three 32x18 multipliers,
  one in each engine, against the four of the requirements, because the
  fourth engine belongs to imb_outer. No multiplier exists outside the
  engines.
- `make pnr` has not completed. The one full-size run reached detailed
  routing after more than an hour on four cores. After global route the
  setup slack at the slow corner is -1.496 ns on the APB read path from
  `i_paddr` through the combinational read multiplexer of imb_regs to
  `o_prdata`, and the engine product paths are down to 0.00 to 0.10 ns. The
  read data must be registered in the setup phase to fix it. The design is
  about 75,000 cells, past the 40,000 at which the requirements allow a
  reduced size or a run unit by unit, and the flow runs it at full size. The
  die is sized from the synthesis area with the ABC buffers still in it, so
  the real utilization is about 32 %. No router DRC count, extracted timing
  or routed-netlist check from X exists yet.
- Started from X, the inner gates stay unknown through the whole reset and
  for 255 clocks after it in a gate-level simulation, because the counter
  that times a long reset is itself unknown. The release counter ends the
  hold, so every gate is known when the internal reset ends, but the rule
  that inner gates clear once the reset has lasted the maximum dead time is
  not met from X.
- Mutant M03 is waived: the mutated line feeds only an elaboration-time
  schedule check, so the netlist does not change, and an eqy run over the
  13,715 partitions of imb_mod takes about two hours.
- With the reset bank the PLL needs about 800 ticks to report lock at the top
  level, and with `k_ff` at 0.5 the current integrators take about 64 ms to
  settle after the gates are enabled. The top-level overshoot test settles
  them first with a raised `ki_ts`.
- In the floating-point model with the PLL in the loop, the current-step
  overshoot at SCR 3 is 7.98 %. The requirement sets the figure at SCR 6 only.
- The top-level gate monitor does not check the O gap between a P and an N
  pulse of one leg, and its minimum-pulse bounds allow one clock of slack.
- The control-datapath harness leaves `o_norm` and the three export structs
  of imb_ctrl unconnected, so only assertions check them.
