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
`doc/architecture.rst`, the design-review table `doc/design_review.rst` and
the layout flow `doc/physical.rst`. Software sees the block through
`sw/hbd_regs.h`.

## Features

- AXI4-Stream pixel ingress with tready tied high, line and frame checks
  (short, long and missing lines discard the frame and are counted), pedestal
  clamp, saturation flag and bright threshold.
- Exact moments M00 to M02 for the all-pixel and bright sets, bright and
  saturated counts and the peak, per tile, with split carries.
- 32-slot feature vectors (25 used) in 24-bit fixed point, each binary point
  the largest that the feature's proven range allows, rounded once to
  nearest-even from exact central moments, with empty-set defaults and flags,
  and temporal features from an 8-frame history. The log2 unit interpolates a
  1,024-segment table to second order.
- A threshold conversion rule for ground tools (specification, Model image)
  under which a floating-point scorer given the block's features reproduces
  its decisions exactly.
- 16 tree lanes in lockstep, one level per stage group, per-level memories
  holding both model banks, Hsiao (39,32) SECDED on every word, and per-lane
  registered copies of every shared read and maintenance signal.
- Exact class sums, per-class thresholds, tile and frame winners, k-of-n
  persistence, invalid decisions on uncorrectable errors or a corrupt bank.
- Trigger pin exactly L cycles after the last beat, taken only from the timed
  frame's own decision, with a status bit, counter and interrupt for a late
  decision. 256-byte records in a memory ring with overflow and write-error
  accounting.
- Model store with two banks, AXI4 loader with header and CRC-32 checks, swap
  at start of frame, a pipelined background scrubber, loss of a READY bank on
  an uncorrectable word, ECC fault injection for tests.
- Feature injection from memory with a specified read-error abort, APB4
  registers with a shadowed set applied at start of frame, counters and a
  level interrupt.

## Layout

| path | contents |
|---|---|
| `rtl/` | RTL, one module per file, `rtl/include/` localparam include files, `rtl/*.f` file lists, `rtl/gen/` the log2 table generator |
| `sw/hbd_regs.h` | C register header |
| `dv/bind/` | bound SystemVerilog checkers, one per unit and one on the top's ports with the corner-case cover points |
| `dv/unit/` | unit testbenches with their own C references |
| `dv/tb/` | top-level testbench: the SystemVerilog env (drivers, monitors and the scoreboard against the C model over DPI-C), the AXI memory models, the tests in `dv/tb/tests/`, the file list `tb.f`, and the C++ sequencer that still runs the tests not yet moved to SystemVerilog |
| `dv/model/` | C reference model of the block |
| `dv/py/` | NumPy stimulus, model-image builder, onnxruntime scorer |
| `dv/accuracy/` | decision-accuracy run |
| `dv/coverage/`, `dv/mutants/` | code coverage flow with its exclusions, mutation table and runner |
| `dv/gate/` | gate-level runs of the synthesized small build |
| `dv/tests/cases/` | case descriptions written by the project (data is generated at test time) |
| `formal/` | SymbiYosys proofs |
| `doc/` | specification, microarchitecture, design review, layout flow |
| `syn/` | ASAP7 flow configuration, constraints, macro models, synthesis, layout and timing scripts |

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

The test command is `make ci`, which `.ci/run` calls after it installs the
Python packages of `dv/requirements.txt` (NumPy, onnx and onnxruntime). The
tools it needs (Verilator 5.052, slang, Yosys with read_slang and
SymbiYosys) must be on PATH, and a missing one fails the run. `.ci/run` also
installs ccache when it is missing, and the Verilator compiles then go
through a cache in `build/ccache`, which the mutant copies share. `make ci` runs every
part below to its end and closes with one `N passed, M failed` line:

- `make lint`: Verilator `-Wall` and slang on the four builds;
- `make elab`: Yosys reads the default build and fails on a latch, a
  combinational loop, an undriven or a multiply driven net;
- `make test`: every unit test, the model's self-test, the stimulus checks
  and the top-level CI sets of the four builds;
- `make formal`: every SymbiYosys proof in `formal/`;
- `make coverage`: line and branch coverage of the unit and top-level CI
  tests, failing below 90 % or on a cover point that is not hit;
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
| small-build netlist (264,797 cells, current RTL) | control outputs known 64 cycles after reset from X, `apb_prdata` known in 24 reads, `main` 2,107 passed, 0 failed | the RTL's result | `make gates` |
| log2 unit error | at most 0.293 x 2^-32 over 718,545 inputs | below 2^-32 | `make test` (log2) |
| log2 features exact in the feature unit test | 100 % (default, small, large) | at least 99.9 % | `make test` (features) |
| scores equal to onnxruntime on the block's features | every valid record | | `make test` (top_*: onnx) |
| latency L | 389 (default), constant | at most 600 at default | `make test` (top_*: rate), `make formal` (trigger) |
| triggers on their exact cycle | 10 of 10 | every one | `make test` (top_*: rate) |
| input rate | 278,525 beats in 278,525 cycles, tready never low | 4 pixels per clock | `make test` (top_*: rate) |
| middle and large builds at the top level | every record, trigger and register equal to the model | | `make test` (top_middle, top_large) |
| record-buffer overflow with AW, W or B held in record modes 0, 1 and 2 | the first 9 records written and the rest dropped and counted | no record lost uncounted | `make test` (top_*: records_hold) |
| scrub pass time | 2 x W x SCRUB_INT cycles at intervals 1, 2 and 8 | one word every SCRUB_INT cycles | `make test` (model_store) |
| code coverage | 100.0 % of 3,520 lines and 99.95 % of 2,075 branches (1 not reached), 13 exclusions with reasons, every cover point hit | 90 % of lines and of branches | `make coverage` |
| mutation campaign | 29 of 30 killed, 1 proved equivalent (m14), none survived or waived | a survivor gets a test or a proof, at most two waived | `make mutants` |
| `make ci` wall time | 31 minutes (1,843 s) on a clean clone with an empty HOME, held to 4 cores, with three layouts sharing the machine (8,300,076 checks passed, 71 top-level tests each at the default and small builds, 5 middle, 6 large, 30 proofs) | about 30 minutes | `.ci/run` |

## Synthesis

`make synth-units` synthesizes each unit alone through the OpenROAD flow's
synthesis step with the ASAP7 macros (`-DHBD_ASAP7`) and times the unplaced
netlist at the slow corner with `syn/constraint.sdc` (2,778 ps clock, port
delays). `make synth` does the same for the whole default build. Each tree
lane keeps its hierarchy through synthesis, so that its registered copies of
the shared read and maintenance signals are not merged again.

Worst setup slack at the default build. Units whose RTL changed after their
run were run again at the integrated state.

| unit | cells | flops | macros | worst slack (ps) |
|---|---:|---:|---:|---:|
| hbd_ingress | 3,723 | 1,014 | 0 | 961 |
| hbd_moments | 59,025 | 9,322 | 0 | 615 |
| hbd_mul_wide 43x52 | 14,755 | 834 | 0 | 1,263 |
| hbd_div 88/87 | 40,871 | 10,607 | 0 | 1,517 |
| hbd_log2 | 21,922 | 2,696 | 0 | 1,515 |
| hbd_features (with history) | 101,980 | 20,341 | 15 | 1,067 |
| hbd_tree_lane | 14,112 | 680 | 19 | 1,364 |
| hbd_scorer (with 16 lanes) | 279,241 | 22,921 | 322 | 845 |
| hbd_ensemble | 30,267 | 5,537 | 0 | 851 |
| hbd_model_store | 11,733 | 2,048 | 0 | 806 |
| hbd_recorder | 14,419 | 2,750 | 4 | 1,054 |
| hbd_regs | 11,625 | 2,105 | 0 | 971 |
| hbd_crc32 | 1,461 | 32 | 0 | 1,499 |

`make synth` on the full default build at the current RTL: 518,470 cells,
68,843 flops and 341 macros with the flow's stock memory limit, worst setup
slack +459 ps (TNS 0), on the path from `apb_paddr[5]` to a counter register
of `hbd_regs`. It took about 90 minutes on the loaded shared machine.

The unit rows above were run before the maintenance queue (skid buffer,
per-lane request copies and the two-stage read response), the registered
issue flags and the held header check, which change `hbd_scorer`,
`hbd_tree_lane` and `hbd_model_store`. Those units were synthesized again
only inside the full build.

These figures are before placement, buffering and clock-tree synthesis.

## Layout

`make pnr` lays the block out unit by unit with the stock OpenROAD flow,
one configuration (`syn/config.mk`) and one constraint file
(`syn/constraint.sdc`: 2,778 ps clock, input and output delays of 30 % of
the period on every port), and `syn/pnr_summary.py` prints the sign-off
table. "Current" in the state column means that the unit's logic has not
changed since its layout, and a commit names an older state. The sub-units of `hbd_moments` and `hbd_features` are laid out
separately and `hbd_scorer` only at the small build, because the full design
is far beyond what the flow routes here (`doc/physical.rst`). No timing
exception is used. Every row below has every net routed, no router
violation and a TNS of 0 at both corners. Slack is in ps.

| unit | parameters | RTL state | cells | macros | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---:|---:|---:|---:|---:|---:|
| crc32 | none | current | 1,572 | 0 | 1,333 | 176 | 1,670 | 77 |
| ingress | default build | current | 4,837 | 0 | 899 | 56 | 1,016 | 30 |
| recorder | default build | current | 15,521 | 4 | 697 | 56 | 943 | 2.2 |
| trigger | default build | current | 440 | 0 | 1,585 | 99 | 1,785 | 44 |
| rst_sync | none | current | 9 | 0 | 1,764 | 73 | 1,861 | 34 |
| axi_rd | module defaults | current | 1,380 | 0 | 906 | 101 | 1,021 | 46 |
| moments_beat | default build | current | 12,532 | 0 | 667 | 57 | 1,378 | 27 |
| moments_seg | W 43 | current | 991 | 0 | 1,198 | 116 | 1,594 | 56 |
| moments_mul | 18x25 | current | 2,992 | 0 | 740 | 62 | 1,393 | 30 |
| moments_acc | W 52, IN_W 43 | current | 2,620 | 0 | 219 | 104 | 703 | 52 |
| features_adder | W 88 | current | 1,621 | 0 | 1,656 | 60 | 1,809 | 28 |
| model_store | default build | current | 13,249 | 0 | 594 | 87 | 881 | 39 |
| injector | default build | current | 7,056 | 0 | 664 | 86 | 914 | 39 |
| mul_43x43 | A_W 43, B_W 43 | current | 11,984 | 0 | 1,262 | 64 | 1,796 | 30 |
| mul_34x52 | A_W 34, B_W 52 | current | 11,731 | 0 | 1,164 | 55 | 1,793 | 25 |
| regs | default build | current | 12,364 | 0 | 800 | 82 | 1,063 | 37 |
| history | default build, `PREV_AT 3`, `MIN_AT 10` | current | 3,168 | 15 | 1,356 | 82 | 1,662 | 9.8 |

Not signed off yet:

- `tree_lane`. Its first run at the current RTL (hand placement, leaf macro
  4 um from the core edge) routed completely: global routing without
  overflow, detailed routing converged in 57 minutes at 12 GB, every net
  routed, WC setup +1,074 ps and hold +51 ps, BC setup +1,394 ps. It fails
  sign-off on two counts. The BC hold slack is -7.8 ps (TNS -19.4 ps) from a
  maintenance write-data flop to a register-file macro's write-data pin,
  whose Liberty hold time is 50 ps, and the flow's final report stops on a
  2 um strip of rows beside the leaf macro whose VSS rails reach no power
  strap. The second run puts the leaf macro against the core edge and
  repairs hold with a 20 ps margin. Its placement came out differently, and
  its global routing ended with 59 overflowed edges. Reruns of global
  routing with `-allow_congestion` stopped at the flow's own incremental
  reroute after the power recovery, which refuses any overflow, so the lane
  needs a placement whose global routing converges (physical implementation
  notes, Results). The lane is a miss after these two runs, and its best
  figures are those of the first run.
- `scorer_small` (the current scorer and lanes at the small build). It
  routed globally without overflow (93,829 nets, WC setup +832 ps and no
  hold violation after global routing). Its detailed routing was stopped by
  the out-of-memory killer at 12 GB in its first pass, while the lane's
  detailed routing held another 12 GB of the machine's 24 GB.
- `ensemble` and `log2` were stopped before or early in detailed routing to
  make room in memory for the lane, here and in an earlier run, and `div`
  and `features_flux` were not started. The detailed router of this OpenROAD version holds 3.5 to 5 GB even for
  the 12,000-cell units, so at most one large and three small layouts fit
  on the machine at a time.

The glue logic of `hbd_moments` and `hbd_features` is laid out in no unit.

`make gates` synthesizes the small build (264,797 cells at the current RTL)
and starts the netlist from X in Icarus with the ASAP7 cell models. Every control output
(`trigger_o`, `irq_o` and every valid, ready and response output) is known
for 64 cycles after reset, and `apb_prdata` is known and as expected in 24
register reads. The `main` test then passes on the netlist flattened from
the Liberty functions in Verilator (2,107 passed, 0 failed, 432 of 432
decisions equal to the double-precision ensemble, 448 of 448 onnx scores).
The run took 28 minutes. An earlier failure of this run was in
the flattening, not the netlist: the macro models were inlined without
`proc`, so no macro memory was ever written.

## Known issues

Each item is a missed target, a check that is not yet run, or a weakness
found by a test, a probe or by reasoning.

- Decision agreement meets the target, but with a thin margin. `make accuracy`
  measures 99.940 % of 21,656 tile-frames with 13 disagreements, and the 95 %
  interval of that count reaches down to about 99.90 %. LOGFLUX_A causes 5 of
  the 13 (COV_B 3, one each for CY_A, VARY_A, COV_A, DCX and DCY). In several
  of them the threshold sits exactly on a test tile's value, because LOGFLUX_A
  is a function of the integer N_A and a quantile taken between repeated
  training values can land on it.
- Timing closure with layout is incomplete. `make pnr` has signed off 17
  units at the current RTL, but not the tree lane, the small-build scorer,
  the ensemble, log2, the divider and the feature engine's flux unit (see
  Layout). The tree lane misses sign-off after two runs at the
  current RTL. Its best run was fully routed with BC hold at -7.8 ps and a
  strip of rows without a VSS strap, and the second placed differently and
  did not converge in global routing. The recorder's first run at the
  current RTL, without a margin, routed with a BC hold slack of -7.6 ps (TNS
  -231.8 ps) on the paths from its RAM wrapper's write buffer into the
  register-file macros' write-data pins, the same 50 ps macro hold time that the lane missed by
  7.8 ps, so hold is now repaired with a 20 ps margin in every layout
  (`syn/config.mk`). The recorder's rerun with the margin passes with only
  2.2 ps of BC hold slack on those paths, because the detailed routes took
  18 ps of the margin. The other rows were run without the margin.
  Before the table's path report was sorted by slack, it named the first
  path group's worst path (a recovery or removal check from `rst_n`), so
  the older rows' path names may not be those of the worst path. OpenSTA drops the extra non-unate arc that the
  ASAP7 fast-corner library gives its XOR, XNOR and
  half-adder cells (STA-1111) and times their conditional arcs only. On the
  tree lane, timing with the fast-corner library alone gave up to 5.5 ps
  less BC hold slack at some endpoints and the same worst slack (physical
  implementation notes, Fast-corner arcs).
- The gate-level Verilator run of `make gates` is two-state and zero-delay
  and has no bound checkers, and X is checked only in the Icarus reset run.
  The run takes 28 to 80 minutes on the shared machine, most of it the
  Verilator build of the flat netlist, which holds about 8.6 GB, so it
  cannot run beside a large layout on this machine.
- The full design is synthesized and timed only before placement (`make
  synth`), and the unit rows of the synthesis table predate the maintenance
  queue (see Synthesis). Keeping the lane hierarchy raised the full design from
  470,416 cells (an earlier diagnostic run) to over 500,000, and the cause
  was not analysed.
- Verilator puts no coverage point on continuous assignments, so `assign`
  statements are not measured, and toggle, expression and FSM coverage were
  not run. `make coverage` does not build the middle and large top-level
  testbenches, so the injector arms for a frame-start or frame-end token that
  the feature queue refuses are reached only by the injector unit test, whose
  feature queue is a model.
- The pixel-path unit test asserts reset at eight places in frames of one
  geometry (T = 64, 3 x 2 tiles) sent without gaps. It never asserts reset
  between edges e + 1 and e + 2 of a beat transferred at edge e that counts
  an event (accepted, discarding or stray), because the specification's count
  edge does not fix whether the unit has passed the event on by then, and the
  testbench fails when a reset lands there. It drives the unit's reset
  directly and releases it just after an edge, as the top's synchronizer
  does, so the synchronizer is tested only at the top level. It also
  requires the unit's token, release, event and status outputs to be low in
  every reset cycle, which the specification implies only through the reset
  values of `STATUS` and the counters.
- Mutant m14 in `hbd_moments` is proved equivalent with SymbiYosys
  (`dv/mutants/m14.sby`), not with eqy or mcy. eqy at the small build did not
  finish in 20 minutes, and its partition around `sof_sent_q` failed at the
  base case because its inputs are free at the partition boundary. The proof
  puts the ingress ahead of the unit and holds the live geometry to the rules
  of the specification. With a refused geometry (W = 0, T = 1024) the mutant
  is visible within 14 cycles of reset, so the equivalence rests on the
  register block refusing such an apply. Constant X bits in the RTL are read
  as 0 in the proof. mcy was not tried.
- The saturated-tile and swap-on-last-beat cover points take the pedestal
  and frame height that the ingress applied to the frame. No CI test makes a
  refused apply that changes `PEDESTAL` or `FRAME_H`, so this is exercised
  only by applies that were taken.

- A pixel decision that misses its trigger time is reported
  (`STATUS.TRIG_LATE`, `CNT_TRIG_LATE`, `IRQ_TRIG_LATE`) and dropped. The
  trigger unit test turns off every checker assertion during its stale-decision
  phase, because Verilator ignores the scope argument of `$assertoff`, and the
  env test checks that the checker fires the expected number of times. The
  frame number that the trigger unit times is proved equal to the frame
  starts counted at the ports, and a last beat is proved never to meet a
  running timer (`formal/ingress`, at the small and default builds only).
  Its reach tasks start from states that meet the proof's invariants rather
  than from reset, because an accepted frame takes over 1,024 cycles, so
  accepts from reset are shown only by the top-level tests.
- The scrubber reads one word a cycle only while the lane memories'
  maintenance read latency is at most 6 cycles. The scorer's is 5 when no
  tree evaluation holds its queue. The large build's model-store test checks
  the scrub read spacing but not a full pass.
- A READY bank lost through a lane read cannot happen in the block and is
  covered only by the model-store proof, which leaves lane errors free.
  `rules_ready_find` meets a scrubber find in a READY bank with a frame start
  and with a `CTRL.LOAD` on each edge around it, but it places them from an
  edge it measures at the ports on an earlier repeat of the same stimulus,
  so it relies on the scrubber's timing repeating exactly.
- The injector's bound of 24 pixel frames in flight is proved only in part.
  `formal/ingress` proves that at most 16 are ahead of the token stream, at
  the small and default builds. Frames that have sent their end token leave
  the ensemble within the latency budget of the feature engine, scorer and
  ensemble, which is argued, not proved. The proof of the injector's counts
  (`formal/injector`) therefore still assumes the bound, and the total is
  asserted only in simulation (at most 15 seen, in the small build's glitch
  test). The frames-ahead proof takes a frame end at the moments unit's
  decision, because a tile token could hide an end token under a refused
  geometry, and the moments checker's `a_one_token` excludes that only in
  simulation. The injector unit test models its neighbours from the unit
  boundary rules, so their cycle timing is approximate. The end of injection
  meeting a `tuser` beat is checked at the top level by `rules_inject_edge`.
- The tie rule of the log2 features is checked only in the feature unit test,
  at ties found with a C model of the log2 table format that is checked bit
  for bit against `hbd_log2`. The top-level model rounds the exact logarithm,
  so it cannot check ties, and its near-tie tolerance (2^-11 LSB for a
  difference of two logarithms at F = 20) has no margin over the worst case
  the 2^-32 bound allows. That bound is measured on 718,545 inputs (both ends,
  the middle and a random point of every segment at every exponent, plus
  random inputs), not proved.
- The FRAC_B clamp at -32 cannot be reached from pixel data and is exercised
  only by made-up moments in the feature unit test.
- A threshold below -2^(23-F) is stored as -2^23, so a floating-point scorer
  given the block's features disagrees with the block at a feature sitting at
  -2^23 (specification, Model image). Ground tools must not produce such
  thresholds, and the random ensembles never do.
- The model's own ensemble statistics still use the image's integer
  thresholds, because the model sees only image bytes. No figure uses them.
- The model bounds the scrubber rather than timing it, because tree
  evaluations and loads hold its reads back by amounts the ports do not show.
  Before the walk's first read after reset its place is known, so the first
  find is checked to within one interval plus 64 cycles. Otherwise the ECC
  counters are compared with the model's range, and the bits a find sets are
  masked until the latest find the specification allows. A lane correction
  that races the scrubber's rewrite leaves `CNT_ECC_CORR` a range for good (2
  to 7 at the end of the small build's `scrub` test), so `scrub` would not
  catch uncounted scrub corrections. The hold-back bound per scored tile and
  the 64-cycle tolerance of the specification's scrub schedule were chosen
  with margin and are checked only by the top-level tests passing, not
  measured on the RTL. The model warns, failing the test, in three cases it
  cannot predict (a swap while a READY-bank loss is undecided, a decision
  while a scrub find may mark the LIVE bank corrupt, the scrubber stopped
  before a planted uncorrectable word is certainly found), which no CI test
  reaches.
- The scorer is laid out at the small build at most (`scorer_small`), so
  the default build's lane array is timed only before placement. Each
  level's feature-vector register drives the 32:1 feature multiplexer of all
  16 lanes without a per-lane copy (about 74,000 flops would be needed, and
  one copy per group of four lanes about 18,400). The read enables and
  prefixes that every lane copies come straight from scorer flops, and their
  fan-out to 16 lanes has not been timed after placement either.
- The model store's maintenance request still reaches the scorer's skid
  buffer combinationally (scrubber choice and port arbiter, then the buffer's
  flops). Only those central flops load it, and the nets from the buffer to
  the lanes start at its registers.
- The scrub hold-back per scored tile (specification, Model store) was
  argued for the maintenance queue, not measured. The queue passes every
  part of `make ci` (see Measured results), and the scrubber's correction
  count at the memory write (design review, Maintenance queue) was added
  after a design review of the queue found corrections counted when the
  queue took the rewrite.
- A scrub rewrite that the queue took before a load started into its bank,
  or before an uncorrectable find emptied it, is not counted but is still
  written into the bank's memory, ahead of the loader's first write. This is
  harmless only because a successful load writes every word of the bank and
  a failed one leaves it EMPTY. The large build's model-store test runs the
  short set, which leaves out the tests of these cases.
- The scorer's reference copy of the maintenance request follows the tag
  pipeline's read schedule (`sc_job_s`), while each lane follows its own
  registered copy of `sc_read_next`. The two are equal by construction and
  compared only in simulation (`a_lane_first_copy`, `a_copy_agrees`), so a
  change to the level-0 read enable must keep `sc_job_s[0]` the registered
  image of `sc_read_next[0]`.
- Count edges (specification, Count edges) are probed at the top level for
  every pixel-beat event, `CNT_TRIGGERS` and `IRQ_TRIGGER`, with a clear or
  W1C on each edge around the count edge (`spec_clear_edge`, `edge_swap`,
  `edge_trigger`, `edge_counters`, `edge_irq_beats`). The edge of
  `CNT_TRIG_LATE`, `IRQ_TRIG_LATE` and `STATUS.TRIG_LATE` is not probed at the
  top level, because no stimulus at the ports makes a pixel decision late. The
  edges of decision, record, load and ECC events are left open by the
  specification.
- A read of the specification against the top-level suite listed 195 rules
  that a top-level test can check, 21 of them then checked by no top-level
  test. The `rules_*`, `edge_*`, `port_*` and `reset_edges` tests now check
  13 of those, and `rules2_frame_length` checks the valid-set rule
  W * H / 4 > L. That rule can be broken only at the large build (L =
  1,291), because the smallest frame has 1,024 beats, so the test refuses
  64 x 64 and 64 x 80 there and takes 68 x 76 (1,292 beats), while at the
  other builds every size is taken. Still unchecked at the top level are
  the exact scrub read spacing and a scrub
  rewrite dropped by a load start (neither is timed from the ports), late
  decisions and `CNT_CLR` clearing `STATUS.TRIG_LATE` (no stimulus makes a
  decision late), and counter wrap and 32-bit frame numbers (2^32 events).
- The `errors_*` tests place read errors on the first, a middle and the
  last beat of a burst by the bursts that a clean read of the same image or
  vectors issued at the same address, so they rely on the read master
  splitting it the same way again. Each test checks the place at which the
  error beat was served and fails if it moved. What the loader reads after a
  failing beat, and whether a load refused for its length reads at all, is
  not specified and not checked. Write errors are checked with one frame
  record in flight at a time near a full ring and across the wrap. A failing
  response that frees a ring slot while the next record of the same band is
  made is not tested, because the making edge of a tile record is not seen at
  the ports. Reset is asserted during a failing load, an injection with a
  pending read error, a held failing write response, an open frame in a
  tvalid gap and a planted fault in a READY bank, and never inside an APB
  access, whose outcome the specification leaves open near reset.
- `rules_ring_rd` and `rules_ready_find` measure the count edge of a record
  and of a scrubber find at the ports and take the making edge one edge
  earlier (specification, Count edges). Their first version took the count
  edge as the making edge and failed at that one edge. The block's timing
  was then written into the specification, which had left it open.
- `port_axi` drives a wrong `RLAST` on purpose, so it turns off the read
  checker's own `RLAST` check (`+rlast_free`) for its run. The top checker
  ends read bursts by their length in every test.
- The testbench changes `rst_n` just after a clock edge, so a release within
  the synchronizer's recovery time before an edge (specification, Reset) is
  not tested. `reset_release` and `reset_edges` check the edges from r on.
- The trigger's pulse witness (a decision in the last sample, then a pulse
  of at least three edges that ends) is searched only at the short build of
  `formal/trigger` (PIXEL_W 12, TILE_MAX 64, LANES 4, TREES 8, DEPTH 2,
  L = 265), where it ends at step 268 of a bounded search to depth 400. At the
  small build it ends at step 386, and that search ran past the 300 s task
  limit on a loaded machine. The trigger proof runs at the short build too.
  The small build's other reach tasks still take the pin through a whole
  latency.
- The model store's load that waits for a RETIRING bank is shown by an
  assertion that is expected to fail under `abc bmc3` (step 49 of a bounded
  search to depth 64), not by a cover, because the cover search was too slow
  for the task limit on a loaded machine.
- A mutant's test is stopped at its first runtime error by a watcher inside
  the process group that timeout(1) makes for the test, so the runner never
  signals a process number. A process that the test moves to a group of its
  own is not stopped and runs to its end. The simulations of `dv/tb/run.sh`
  run under their own timeout(1) and are such processes, and no row uses
  that script now (found by reasoning).
- `review_no_model` relies on the testbench's random initial state reaching
  the lane memories, which is not visible at the ports.
- A reset of the block alone while read bursts are outstanding leaves the
  read master with no record of them, so `m_axi_rready` stays low for their
  beats and a slave that was not reset with the block stalls the next load.
  The specification does not say that the AXI slaves are reset with the
  block, and the testbench always resets its memory models with it (found by
  reasoning).
- The loader reads `ECC_INJ` and `ECC_INJ_WORD` when it writes the word,
  while the model takes them at the `CTRL.LOAD` command, so the two differ
  if software changes them during a load. `ECC_INJ.ARM` is cleared one cycle
  after the faulted word is written, so an `ECC_INJ` write at that edge is
  lost. Neither moment is fixed at the ports, and no test writes `ECC_INJ`
  during a load (found by reasoning).
- STATUS shows a command's effect one edge after the command's write edge.
  `CTRL.HIST_CLR`, `CTRL.LOAD` and an accepted `CTRL.INJECT` act through
  one-cycle pulses after their write edge, and the APB read data is taken in
  the setup phase, so a STATUS read in the access right behind the write
  still shows `HIST_PEND`, `LOAD_BUSY` and `INJ_ACTIVE` clear and the load's
  target bank in its old state. `edge_status_commands` first expected the
  effect in that read and failed at the small and default builds. The
  specification now states the delay (specification, Registers), and the
  test checks that the first read shows the old state and the next one the
  new state. Software that polls `LOAD_BUSY` must ignore the first read
  behind `CTRL.LOAD`, or it can take the load as finished. Showing the
  command at once would need the pulses ORed into STATUS and the model
  store's next state for the target bank, which was not built.
- The `rules2_*` tests check rules added in a later read of the
  specification. Two of those rules are still checked by no top-level test:
  a bank that becomes READY in the cycle in which a frame start resolves a
  pending swap (specification, Requests that meet), and a dropped pixel
  frame and an injected frame starting in one cycle (specification,
  Registers). Neither the cycle in which a frame start resolves a swap nor
  the start of an injected frame is timed at the ports. The rule that the
  last 16 persistence entries are kept whatever n is was already checked by
  `spec_persist`, whose k = 4, n = 16 step triggers only by counting frames
  decided under n = 3.
- `rules2_load_busy` and `rules2_write_response` place a command or a write
  response from an edge they measure at the ports on an earlier repeat of
  the same stimulus (the end of a load, the making edge of a record that
  finds the buffer full), so they rely on that timing repeating exactly
  under a steady bus. `rules2_apply_inject` and the RETIRING step of
  `rules2_load_busy` read STATUS within about 15 edges of a frame's last
  beat and rely on that frame not being decided yet. Each checks this
  through `CNT_DECIDED` and fails when it does not hold.
- The testbench compares a read with the model's state at the edge that
  completes the read, one edge later than the setup phase whose value the
  read returns (specification, Registers). A compared read one edge after
  an update would therefore expect the new value. The tests that read such
  edges use uncompared reads and check them against the specification's
  values instead. The model also decides a pixel frame at its last beat and
  runs an injection at once, so STATUS and counters read within the
  pipeline's delay are not compared with it.
- A release read of every unit against the specification worked through
  meeting requests, full queues, errors, resets and the tested parameter
  ranges (design review, Release review). It found the lost swap request and
  the late ring write pointer, both fixed, and the STATUS delay above. It
  also listed these weaknesses, found by reasoning and not shown by a test:
  - The tree lanes' context FIFO (4 entries), frame FIFO (4) and vector FIFO
    (2) and the feature engine's control FIFO (2) are large enough only
    because tiles are at least 16 cycles apart and a tile has at least 4
    slots (W and T at least 64). This is asserted in simulation
    (`a_ctx_room`, `a_frame_room`, `a_vec_room`, `a_slots_min`,
    `a_ctrl_room`) and proved nowhere. No top-level build runs 8, 32 or 64
    slots per tile, and the lane unit test runs 4 slots at depth 8 only in
    one build (`make test`, lane).
  - During a long feature injection with 16 or more slots per tile, the
    lane memories are busy in almost every cycle, and loader writes and
    scrub accesses get only the gaps at frame tokens. A load started then
    can take far longer than usual. It is not a hang, because the injection
    ends, and nothing measures it.
  - The ingress line checks rely on the live set arriving exactly two
    cycles after its request (`a_ctx_answer` in simulation only). The
    history keeps stale RAM data in its previous-entry registers for a tile
    with no history, which every use masks with `hist_none`.
  - Timing is shown at the default parameters only. At TILE_MAX 1024 the
    moment accumulator halves grow from 26 to 28 bits (the accumulator has
    219 ps of setup slack after layout at the default build), and the
    divider grows to 94/93 bits.
  - A write of `ECC_INJ` with a partial byte strobe merges the read value
    of `ARM`, so a write at the edge where the fault is written can re-arm
    it. A `RING_RD` value at or above `RING_SIZE`, and a change of
    `RING_BASE` or `RING_SIZE` while `REC_BUSY` is 1, have no specified
    outcome. `REC_BUSY` and the nine-record rule of the specification are
    loosely tied, so STATUS reads during an injection are not compared with
    the model in full.
  - The RAM wrappers' write-buffer valid flag and macro output flag are not
    reset, which matters only before the first clock edge.
  - The pixel-path unit test's stimulus and the feature unit test's
    stimulus do not change with the simulator seed, and the six feature
    mutants are judged at the default build of the feature unit test only.
