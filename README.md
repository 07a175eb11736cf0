# Herberton-BDT

Herberton-BDT is a solar flare trigger for a space EUV imager, delivered as
Verilog-2005 RTL with a SystemVerilog testbench under Verilator and a C
reference model over DPI-C. It takes four 16-bit pixels per clock on
AXI4-Stream, sums exact raster moments over up to 64 tiles of a frame up to
4096 x 4096, derives 32 fixed-point features per tile, scores them with a
boosted ensemble of up to 256 depth-6 trees on 16 lanes and raises
`trigger_o` exactly L cycles after the frame's last beat. Records go to a
ring in memory over AXI4, models load over AXI4 with CRC-32 into two
SECDED-protected banks, and APB4 registers control it. The target is one
360 MHz clock on ASAP7.

```
 s_axis ─► ingress ─► moments ─► features ─► scorer ─► ensemble ─► recorder ─► m_axi (write)
              │          │       (history)    ▲  ▲        │
              │          │                    │  │        └─► trigger ─► trigger_o
              └─ start of frame ─► regs       │  └─ injector ◄─┐
                           model_store ───────┘ lane memories  │
                                ▲                              │
                                └──── axi_rd ◄─────────────────┴─ m_axi (read)
 apb ─► regs ─► irq_o
```

The specification is `doc/interface.rst`. The microarchitecture is in
`doc/architecture.rst`, the design review in `doc/design_review.rst`, the
verification notes in `doc/verification.rst` and the layout flow and its
results in `doc/physical.rst`. Software sees the block through
`sw/hbd_regs.h`.

## Features

- AXI4-Stream pixel ingress with tready tied high, line and frame checks
  (short, long and missing lines discard the frame and are counted), pedestal
  clamp, saturation flag and bright threshold.
- Exact moments M00 to M02 for the all-pixel and bright sets, bright and
  saturated counts and the peak, per tile, with split carries.
- 32-slot feature vectors (25 used) in 24-bit fixed point, rounded once to
  nearest-even from exact central moments, with empty-set defaults and flags,
  and temporal features from an 8-frame history. The log2 unit interpolates a
  1,024-segment table to second order.
- A threshold conversion rule for ground tools (specification, Model image)
  under which a floating-point scorer given the block's features reproduces
  its decisions exactly.
- 16 tree lanes in lockstep, one level per stage group, per-level memories
  holding both model banks and Hsiao (39,32) SECDED on every word.
- Exact class sums, per-class thresholds, tile and frame winners, k-of-n
  persistence, invalid decisions on uncorrectable errors or a corrupt bank.
- Trigger pin exactly L cycles after the last beat, with a status bit,
  counter and interrupt for a late decision. 256-byte records in a memory
  ring with overflow and write-error accounting.
- Model store with two banks, AXI4 loader with header and CRC-32 checks, swap
  at start of frame, a pipelined background scrubber and ECC fault injection
  for tests.
- Feature injection from memory, APB4 registers with a shadowed set applied
  at start of frame, counters and a level interrupt.

| path | contents |
|---|---|
| `rtl/` | RTL, one module per file, `rtl/include/` localparam include files, `rtl/*.f` file lists, `rtl/gen/` the log2 table generator |
| `dv/tb/` | top-level testbench (interfaces, env package with the AXI memory slaves, tests in `dv/tb/tests/`, file list `tb.f`) |
| `dv/model/`, `dv/py/` | C reference model, NumPy stimulus, model-image builder and onnxruntime scorer |
| `dv/unit/`, `dv/bind/` | unit testbenches with their own C references, bound checkers |
| `dv/coverage/`, `dv/mutants/`, `dv/accuracy/`, `dv/gate/` | coverage flow, mutation table and runner, accuracy run, gate-level runs |
| `dv/tests/cases/` | case descriptions written by the project (data is generated at test time) |
| `formal/`, `syn/`, `sw/`, `doc/` | proofs, ASAP7 flow scripts, register header, documents |

## Builds

| build | file list | PIXEL_W | TILE_MAX | LANES | TREES | DEPTH | L |
|---|---|---|---|---|---|---|---|
| default | `rtl/build_default.f` | 16 | 512 | 16 | 256 | 6 | 389 |
| small | `rtl/build_small.f` | 12 | 64 | 4 | 64 | 4 | 383 |
| middle | `rtl/build_middle.f` | 14 | 256 | 8 | 128 | 5 | 386 |
| large | `rtl/build_large.f` | 16 | 1024 | 4 | 512 | 8 | 1291 |

The 600-cycle latency target applies to the default build. L grows with
TREES / LANES, so the large build's L is above it.

## Build and test

The test command is `make ci`. `.ci/run` calls it after it installs ccache
and the Python packages of `dv/requirements.txt` (NumPy, onnx and
onnxruntime), the latter into a virtual environment in `build/venv`.
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Yices and Bitwuzla must be on
PATH, and a missing one fails the run. `make ci` runs every part below to
its end and closes with one `N passed, M failed` line:

- `make lint`: Verilator `-Wall` and slang on the four builds;
- `make elab`: Yosys reads the default build and fails on a latch, a
  combinational loop, an undriven or a multiply driven net;
- `make test`: every unit test, the model's self-test, the stimulus checks
  and the top-level CI sets of the four builds (`dv/tb/run.sh BUILD`);
- `make formal`: every SymbiYosys task in `formal/`;
- `make coverage`: line and branch coverage of the unit and top-level CI
  tests, failing below 90 % or on a cover point that is not hit (in
  `make ci` the default and small top-level sets run once, with coverage
  on, and the report merges their data);
- `make mutants`: the 30 deliberate test bugs of `dv/mutants/mutants.tsv`,
  each applied to a copy and run against its test.

A test listed in `dv/known_failures.txt` is reported but does not fail the
run. Outside CI: `make accuracy` (decision accuracy, about 30 minutes),
`dv/tb/run.sh default full4k` (two 4096 x 4096 frames), `make synth` and
`make synth-units` (synthesis and timing before placement), `make pnr`
(layout unit by unit) and `make gates` (gate-level runs).

## Measured results

Each figure names the target that measured it. Runs were on the shared
development machine.

| figure | result | target | measured by |
|---|---|---|---|
| tile decisions equal to the double-precision ensemble with real thresholds | 99.940 % of 21,656 (13 disagreements) | at least 99.9 % | `make accuracy` |
| largest feature-to-threshold distance in a disagreement | 0.429 LSB | within 1 LSB | `make accuracy` |
| features correctly rounded against double precision | 99.9997 % of 371,460, worst 0.50004 LSB (one DLOGMIN value next to a tie) | at least 99.9 %, none over 1 LSB | `make accuracy` |
| decisions in the CI sets | accuracy 100 % of 1,280 (default and small), stress 99.92 % of 1,280 (one disagreement each) | at least 99.9 % | `make test` (top_default, top_small) |
| two 4096 x 4096 frames | 128 of 128 decisions agree, every record and trigger equal to the model | | `dv/tb/run.sh default full4k` |
| small-build netlist (264,797 cells) at main 20402f7 | control outputs known 64 cycles after reset from X, `apb_prdata` known in 24 reads, `main` 2,112 passed, 0 failed, as on the RTL | the RTL's result | `make gates` |
| units synthesized alone, timed before placement at WC and BC (14 units) at main cc65724 | every setup slack positive, TNS 0, least 615 ps at WC (`hbd_moments`) | no negative slack at 2,778 ps | `make synth-units` |
| full default build synthesized and timed before placement at main 54a292a | 519,484 cells, 68,844 flops, 341 macros, setup slack +558 ps at WC and +1,098 ps at BC, TNS 0 | no negative slack at 2,778 ps | `make synth` |
| log2 unit error | at most 0.293 x 2^-32 over 718,545 inputs | below 2^-32 | `make test` (log2) |
| log2 features exact in the feature unit test | 100 % (default, small, large) | at least 99.9 % | `make test` (features) |
| scores equal to onnxruntime on the block's features | every valid record | | `make test` (top_*: onnx) |
| latency L | 389 (default), constant | at most 600 at default | `make test` (top_*: rate), `make formal` (trigger) |
| triggers on their exact cycle | 10 of 10 | every one | `make test` (top_*: rate) |
| input rate | 278,525 beats in 278,525 cycles, tready never low | 4 pixels per clock | `make test` (top_*: rate) |
| middle and large builds at the top level | every record, trigger and register equal to the model | | `make test` (top_middle, top_large) |
| record-buffer overflow with AW, W or B held in record modes 0, 1 and 2 | the first 9 records written and the rest dropped and counted | no record lost uncounted | `make test` (top_*: records_hold) |
| scrub pass time | 2 x W x SCRUB_INT cycles at intervals 1, 2 and 8 | one word every SCRUB_INT cycles | `make test` (model_store) |
| code coverage | 100.0 % of 3,528 lines and 99.95 % of 2,077 branches (1 not reached), 13 exclusions with reasons, every cover point hit | 90 % of lines and of branches | `make coverage` |
| mutation campaign | 29 of 30 killed, 1 proved equivalent (m14), none survived or waived | a survivor gets a test or a proof, at most two waived | `make mutants` |
| `make ci` wall time | 30 minutes (1,827 s) on a clean clone with an empty HOME, beside two to three layouts; 8,303,310 checks passed, 101 top-level tests each at the default and small builds, 9 middle, 10 large, 59 formal tasks. An earlier run of 8,302,412 checks took 18 minutes (1,104 s) with nothing else running | about 30 minutes | `.ci/run` |

## Layout

`make pnr` lays the block out unit by unit with the stock OpenROAD flow, one
configuration (`syn/config.mk`) and one constraint file
(`syn/constraint.sdc`: 2,778 ps clock, maximum input and output delays of
30 % of the period and minimum delays of a flop of the same clock on every
port). The full design is far beyond what the flow routes on
our machines, so the sub-units of `hbd_moments` and `hbd_features` are laid
out separately at the default build, `hbd_moments` whole at the small build,
and `hbd_features` and `hbd_scorer` at the small build in the flow's
hierarchical mode, with their sub-units hardened first as blocks. A unit or
block is signed off when every net is
routed, the router reports no violation and no setup or hold slack is
negative at WC or BC. The figures of every run are in `doc/physical.rst`
(Results).

| unit | build | state |
|---|---|---|
| crc32, rst_sync, axi_rd, ingress, recorder, trigger, injector, regs, model_store, moments_beat, moments_seg, moments_acc, moments_mul, history, mul_34x52, mul_43x43, div, features_adder, ensemble, tree_lane | default | signed off at the current RTL with the ports' minimum delays |
| log2, features_flux | default | signed off before the ports' minimum delays, so hold at their ports is not shown |
| moments_small | small | signed off before the ports' minimum delays, so hold at its ports is not shown, and its run with them was stopped in detailed routing |
| scorer_hier: hbd_tree_lane block | small | signed off at the current RTL with the ports' minimum delays and the fixed `clk` pin |
| scorer_hier: hbd_scorer parent | small | stopped in clock-tree synthesis: hold left at -255 ps WC at its inputs, and 12,371 hold buffers could not be placed |
| features_hier: both hbd_mul_wide blocks | small | signed off before the ports' minimum delays |
| features_hier: hbd_div and hbd_features_flux blocks | small | stopped unfinished in detailed routing |
| features_hier: hbd_features parent | small | not run with the final blocks |

## Known issues

Each item is a missed target, an open check or a weakness found by a test, a
probe or by reasoning, with the document that explains it.

- Hold at the ports with the ports' minimum delays is shown only for the units of the first layout row and the scorer's lane block. `log2`, `features_flux`, `moments_small` and the feature engine's blocks were laid out when every port's minimum delay equalled its maximum (833 ps), under which no hold check at a port can fail, so hold at their ports is not shown, a missed target (physical implementation, Results).
- Each unit is timed with an ideal clock at its ports, so clock skew between units is not covered, and no port of `hbd_top` is timed on a layout of the whole block. The port model is pessimistic the other way as well: hold repair pads every input path to a flop by the unit's whole clock insertion delay, which added 16,672 buffers to `ensemble` and 15,583 to `recorder` (physical implementation, Results).
- Release 1.0 is not claimed, because the glue of `hbd_scorer` and `hbd_features` is not yet in a signed-off layout. With the ports' minimum delays the scorer's hierarchical parent pads every input by the lanes' internal clock latency, and its hold repair after clock-tree synthesis left -255 ps WC after 29,736 buffers, of which 12,371 could not then be placed, so its flow stopped there, a missed target at its second run. The feature engine's divider and flux blocks and its parent have not finished (physical implementation, Hierarchical units).
- `make pnr` with the merged rules has been run for `scorer_hier` only, and not to the end of its parent. The feature engine's figures come from a run with its own rules (physical implementation, Hierarchical units).
- Decision agreement is 99.940 % against a 99.9 % target, a thin margin (verification notes, Accuracy).
- The default build's lane array and its 16-lane fan-outs are timed only before placement (physical implementation, Timing limits).
- Timing is shown at the default parameters only (physical implementation, Timing limits).
- OpenSTA drops one fast-corner arc of the XOR, XNOR and half-adder cells, so BC figures are slightly optimistic (physical implementation, Fast-corner arcs).
- The gate-level Verilator run is two-state and zero-delay and has no bound checkers (physical implementation, Gate level).
- Coverage counts no continuous assignment, and the middle and large top-level sets are not in it (code coverage, What Verilator measures).
- A reset on an event's count edge has shown only one of its two allowed outcomes in the pixel-path unit test, and the trigger unit test runs its stale-decision phase without the checker's three decision rules (verification notes, Unit tests).
- The log2 tie rule is checked only in the feature unit test, and the 2^-32 bound is measured, not proved (verification notes, Features).
- A threshold below -2^(23-F) is stored as -2^23, which ground tools must not produce (specification, Model image).
- The model bounds the scrubber instead of timing it, so `scrub` would miss an uncounted scrub correction (verification notes, Reference model).
- STATUS and the counters are bounded rather than predicted for a few edges after a frame starts or ends, around a pixel decision and during an injection, and polls for the end of a load are not compared with the model (verification notes, Reference model).
- Some rules of the specification are still checked by no top-level test, among them T = 1,024 at the large build and whole 4096 x 4096 frames in CI (verification notes, Top-level rules).
- Reserved bits of tree words are tried only all set, and a fault in them only as one corrected bit of a node word. A `RING_RD` at or above `RING_SIZE` is tested only with no record buffered (verification notes, Control sections).
- Several tests rely on a timing measured at the ports repeating on a second run (verification notes, Timing that tests measure on a repeat).
- The next-edge case of a reset release inside the synchronizer's recovery time and an APB access phase with pready low are not tested (verification notes, Errors and resets).
- No APB access or pixel beat is held across a reset pulse between edges, and the env's check of the outputs in reset skips edge 1 of the first reset, where the random initial state shows on them (verification notes, Errors and resets).
- The injector's 24-frame bound is proved only in part, and the lane and feature FIFO bounds are proved only at the small, default and a four-slot build (verification notes, Formal proofs).
- The feature queue's room for the feature stream is proved only at the small and default builds, from stream rules at the moment stream that are argued from the geometry rather than proved or checked in simulation, and at the large build it rests on the gap between bands, which no proof uses (verification notes, Formal proofs).
- The trigger's pulse witness and the model store's RETIRING wait are covered at the small build only from states that meet the proofs' invariants. From reset they are searched at a reduced build or by an assertion expected to fail (verification notes, Formal proofs).
- The top-level env was measured about 1.5 times slower than the earlier C++ testbench before its waiting threads were moved onto sleepers, and that comparison was not repeated, as the C++ testbench is no longer in the tree (verification notes, Top-level testbench).
- The compile gate of `make ci` judges memory when a compile starts, so memory that another program takes later can still kill a compile. A compile killed three times, or held back 900 s with no compile of its tree running, fails its part (verification notes, CI run time).
- Mutant m14 is proved equivalent with SymbiYosys, not with eqy or mcy (verification notes, Mutation).
- Limits found by reading the design: scrub read rate, maintenance starved by long injections, unspecified ring changes, a `RING_RD` beyond the ring overwriting unread slots, and the recorder's two staging slots, whose overflow is not in the specification and is argued rather than checked for injected records (microarchitecture, Known limits).
