# Herberton-BDT

Herberton-BDT is a solar flare trigger for a space EUV imager, delivered as
Verilog-2005 RTL with a SystemVerilog testbench under Verilator. It takes
four 16-bit pixels per clock on AXI4-Stream, sums exact raster moments over up
to 64 tiles of a frame up to 4096 x 4096, derives 32 fixed-point features per
tile, scores them with a boosted ensemble of up to 256 depth-6 trees on 16
lanes and raises `trigger_o` exactly L cycles after the frame's last beat.
Records go to a ring in memory over AXI4, models load over AXI4 with CRC-32
into two SECDED-protected banks, and APB4 registers control it. The target is
one 360 MHz clock on ASAP7.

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

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst` and the design-review table `doc/design_review.rst`.
Software sees the block through `sw/hbd_regs.h`.

## Features

- AXI4-Stream pixel ingress with tready tied high, line and frame checks
  (short, long and missing lines discard the frame and are counted), pedestal
  clamp, saturation flag and bright threshold.
- Exact moments M00 to M02 for the all-pixel and bright sets, bright and
  saturated counts and the peak, per tile, with split carries.
- 32-slot feature vectors (25 used) in 24-bit fixed point, rounded once to
  nearest-even from exact central moments, with empty-set defaults and flags,
  and temporal features from an 8-frame history.
- 16 tree lanes in lockstep, one level per stage group, per-level memories
  holding both model banks, Hsiao (39,32) SECDED on every word.
- Exact class sums, per-class thresholds, tile and frame winners, k-of-n
  persistence, invalid decisions on uncorrectable errors or a corrupt bank.
- Trigger pin exactly L cycles after the last beat, 256-byte records in a
  memory ring with overflow and write-error accounting.
- Model store with two banks, AXI4 loader with header and CRC-32 checks, swap
  at start of frame, background scrubber, ECC fault injection for tests.
- Feature injection from memory, APB4 registers with a shadowed set applied
  at start of frame, counters and a level interrupt.

## Layout

| path | contents |
|---|---|
| `rtl/` | RTL, one module per file, `rtl/include/` localparam include files, `rtl/*.f` file lists, `rtl/gen/` the log2 table generator |
| `sw/hbd_regs.h` | C register header |
| `dv/bind/` | bound SystemVerilog checkers, one per unit and one on the top's ports |
| `dv/unit/` | unit testbenches with their own C references |
| `dv/tb/` | top-level testbench, DPI-C sequencer and scoreboard |
| `dv/model/` | C reference model of the block |
| `dv/py/` | NumPy stimulus, model-image builder, onnxruntime scorer |
| `dv/tests/cases/` | case descriptions written by the project (data is generated at test time) |
| `formal/` | SymbiYosys proofs |
| `doc/` | specification, microarchitecture, design review |
| `syn/` | ASAP7 flow configuration, constraints, macro models, synthesis and timing scripts |

## Builds

| build | file list | PIXEL_W | TILE_MAX | LANES | TREES | DEPTH | L |
|---|---|---|---|---|---|---|---|
| default | `rtl/build_default.f` | 16 | 512 | 16 | 256 | 6 | 389 |
| small | `rtl/build_small.f` | 12 | 64 | 4 | 64 | 4 | 383 |
| large | `rtl/build_large.f` | 16 | 1024 | 4 | 512 | 8 | 1291 |

## Build and test

The test command is `make ci`. It runs:

- `make lint`: Verilator `-Wall` and slang on the three builds;
- `make elab`: Yosys reads the default build and fails on a latch, a
  combinational loop, an undriven or a multiply driven net;
- `make test`: every unit test, the model's self-test, the stimulus checks and
  the top-level CI sets of the small and default builds, each ending in an
  `N passed, M failed` line, with a total;
- `make formal`: every SymbiYosys proof in `formal/`.

`.ci/run` installs the Python packages of `dv/requirements.txt` (NumPy, onnx
and onnxruntime) and calls `make ci`. The tools it needs (Verilator 5.052,
slang, Yosys with read_slang, SymbiYosys) must be on PATH. A test listed in
`dv/known_failures.txt` is reported but does not fail the run.

## Measured results

Each figure names the target that measured it. Runs were on the shared
development machine.

| figure | result | target | measured by |
|---|---|---|---|
| features correctly rounded against double precision | 100 % of 24,072 (default), 100 % of 23,193 (small), worst 0.5 LSB | at least 99.9 %, none over 1 LSB | `make test` (top_default, top_small: accuracy) |
| log2 features exact in the feature unit test | 99.977 % (default), 100 % (small, large), worst 1 LSB | at least 99.9 % | `make test` (features) |
| log2 unit error | at most 0.489 x 2^-29 | below 2^-29 | `make test` (log2) |
| tile decisions equal to the double-precision ensemble | 99.77 % of 1,280 (default, 3 disagreements), 99.92 % of 1,280 (small, 1) | at least 99.9 % | `make test` (top_default, top_small: accuracy) |
| largest feature-to-threshold distance in a disagreement | 0.437 LSB | within 1 LSB | same |
| scores equal to onnxruntime on the block's features | every valid record | | `make test` (top_*: onnx) |
| latency L | 389 (default), 383 (small), constant | at most 600 at default | `make test` (top_*: rate), `make formal` (trigger) |
| triggers on their exact cycle | 10 of 10 | every one | `make test` (top_*: rate) |
| input rate | 278,525 beats in 278,525 cycles, tready never low | 4 pixels per clock | `make test` (top_*: rate) |
| two 4096 x 4096 frames | every record and trigger equal to the model | | `dv/tb/run.sh default full4k` |

## Synthesis

`make synth-units` synthesizes each unit alone through the OpenROAD flow's
synthesis step with the ASAP7 macros (`-DHBD_ASAP7`) and times the unplaced
netlist at the slow corner with `syn/constraint.sdc` (2,778 ps clock, port
delays). `make synth` does the same for the whole default build. Worst setup
slack of the units that finished, at the default build:

| unit | cells | flops | macros | worst slack (ps) |
|---|---:|---:|---:|---:|
| hbd_ingress | 3,723 | 1,014 | 0 | 961 |
| hbd_moments | 59,025 | 9,322 | 0 | 615 |
| hbd_mul_wide 43x52 | 14,755 | 834 | 0 | 1,263 |
| hbd_div 88/87 | 40,871 | 10,607 | 0 | 1,517 |
| hbd_log2 | 16,313 | 1,633 | 0 | 1,477 |
| hbd_features (with history) | 97,115 | 19,240 | 15 | 1,235 |
| hbd_tree_lane | 13,842 | 575 | 19 | 1,283 |
| hbd_ensemble | 30,267 | 5,537 | 0 | 851 |
| hbd_model_store | 9,427 | 1,592 | 0 | 1,308 |
| hbd_recorder | 14,419 | 2,750 | 4 | 1,054 |
| hbd_regs | 11,565 | 2,068 | 0 | 997 |
| hbd_crc32 | 1,461 | 32 | 0 | 1,499 |
| hbd_scorer | refused by synthesis | | | |

These figures are before placement, buffering and clock-tree synthesis.

## Known issues

Each item is a missed target, a check that is not yet run, or a weakness
found by a test, a probe or by reasoning.

- Decision agreement with the double-precision ensemble is 99.77 % of 1,280
  tile-frames at the default build, below the 99.9 % target (99.92 % at the
  small build). The best figure came from thresholds drawn from training
  frames of another seed; thresholds drawn from the test frames' own features
  give 99.38 %. Every disagreement has a feature within 0.44 LSB of a
  threshold and the features are 100 % correctly rounded, so the gap comes
  from the 24-bit feature format. The test is listed in
  `dv/known_failures.txt`.
- Timing at 360 MHz is measured only on synthesized, unplaced netlists.
  `make synth` and `make synth-hbd_scorer` fail, because the flow infers the
  scorer's per-level vector chain (`sc_vec`, 6,400 bits) as a memory over its
  4,096-bit limit. It is a register chain with constant indices and must be
  written as one register per level. With the limit raised for diagnosis
  only, the full design has 470,416 cells, 64,789 flops and 341 macros, and
  fails by 5.8 ns. All 896 violating endpoints are level-4 and level-5 lane
  memory address pins. Synthesis merged the 16 lanes' identical address
  muxes into one gate per bit that drives 256 macro pins. Every other path
  has at least 583 ps of slack. Placement did not finish in 62 minutes on the
  scorer, so whether buffering closes this is unknown. The likely fix is to
  register the address per lane and keep the copies apart. Full synthesis
  takes about 40 minutes. `make pnr` (layout at both corners and gate-level
  simulation) does not exist yet.
- Code coverage (`make coverage`, about 11 minutes, outside `make ci`)
  reached 99.9 % of lines and 99.7 % of branches over the unit and top-level
  CI tests, with 15 exclusions listed with reasons in
  `dv/coverage/exclusions.txt`. Verilator puts no coverage point on
  continuous assignments, so about 1,000 `assign` statements (all of
  `hbd_top.v` and `hbd_tree_lane.v`) are not measured, and toggle, expression
  and FSM coverage were not run. Two injector arms (the feature queue refusing
  an injected frame-start or frame-end token) are reachable only in a build
  slower than 16 slots per tile, which the top-level testbench does not run.
  None of the customer's corner cases has a cover property yet.
- The mutation campaign (`make mutants`, 30 deliberate one-line faults applied
  to copies, outside `make ci` because it takes about an hour of CPU) killed
  28. Mutant m16 in `hbd_regs` (the ring-configuration pulse one cycle early)
  survives and needs a new register test. Mutant m14 in `hbd_moments` is
  waived as equivalent by reasoning, because eqy did not finish on it.
- The two full 4096 x 4096 frames run as `dv/tb/run.sh default full4k`
  (about 16 minutes), outside `make ci`. They passed on the current build
  with every record and trigger matching the model and 100 % of 1,720
  features correctly rounded, and their decision agreement with the
  double-precision ensemble was 94.5 % of 128 tile-frames (7 disagreements,
  each within 0.44 LSB of a threshold). The large build has unit tests but no
  top-level test.
- The top-level test compares `RING_WR`, `REC_INFLIGHT`, the record counters
  and `irq_o` only when the block is idle, and it cannot time a record-buffer
  overflow, so buffer-full overflow is covered only by the recorder unit
  test. `a_prdata_known` cannot fail in two-state simulation.
- A pixel decision that reaches the trigger unit after its timer expired is
  dropped with no status bit or counter. Only the simulation checker flags it.
- The injector waits for every result of an injected frame before it exits,
  so a missing result would hang it. It clamps its count of pixel frames in
  flight at zero, which would hide a miscount, and the counter's width bound is
  argued, not proved. It has no unit test of its own.
- The model store counts a scrub correction at detection even when its
  write-back is later dropped, and it does not drop a write-back accepted in
  the cycle a load starts into that bank (harmless, because the load rewrites
  every word). `MODEL_IDn` keeps its value when a bank becomes EMPTY. The
  upper 96 bits of the CRC beat are not checked.
- The round-half-even tie rule of the log2 features is not checked by any
  test, because the log2 unit's output hits an exact tie too rarely.
- `rtl/hbd_regs.v` is about 1,050 lines, over the 600-line guideline.
- Several unit tests take longer than a minute on a loaded machine, almost
  all of it compilation, and the default build's top-level CI set takes
  about five and a half minutes.
- The specification leaves open the persistence bits above n in record word
  7 (written as zero), a double ECC test fault on one bit, the abort point of
  an injection read error and `IRQ_INJ_DONE` after an abort. The model masks
  these fields.
