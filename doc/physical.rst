Herberton-BDT physical implementation
=====================================

The block is laid out with the stock OpenROAD flow on ASAP7 at the 360 MHz
core clock. The full default build has 519,484 cells and 341 macros after
synthesis (see Synthesis), which is far beyond what the flow routes on our
machines, so we lay it out
unit by unit. Every unit uses the same configuration (``syn/config.mk``) and
the same constraints (``syn/constraint.sdc``), which put a 2,778 ps clock on
``clk`` and delays on every other port: a maximum of 30 % of the period on
inputs and outputs, a minimum of 30 ps on inputs and -50 ps on outputs. The three largest units are split into their sub-units, and the scorer
is laid out at the small build only.

Synthesis
---------

``make synth-units`` synthesizes each unit alone through the flow's synthesis
step with the ASAP7 macros (``-DHBD_ASAP7``) and times the unplaced netlist
with ``syn/constraint.sdc`` at the WC and BC corners. ``make synth`` does the
same for the whole default build. Each tree lane keeps its hierarchy through
synthesis, so that its registered copies of the shared read and maintenance
signals are not merged again. Before placement only data pins and setup are
timed, because resets are unbuffered and the clock is ideal until then. The
cell count includes the macros. The cell area is the sum of the standard-cell
footprints, and the macro area that of the macro outlines.

.. list-table:: Unplaced units at the default build, main cc65724 (``make synth-units``)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - macros
     - cell area (um²)
     - macro area (um²)
     - WC setup slack (ps)
     - BC setup slack (ps)
   * - ``hbd_mul_wide`` 34 x 52
     - 11,894
     - 751
     - 0
     - 1,563
     - 0
     - 1,433
     - 1,900
   * - ``hbd_mul_wide`` 43 x 43
     - 12,120
     - 701
     - 0
     - 1,599
     - 0
     - 1,506
     - 1,900
   * - ``hbd_div`` 88/87
     - 40,871
     - 10,607
     - 0
     - 7,064
     - 0
     - 1,517
     - 1,900
   * - ``hbd_log2``
     - 22,205
     - 2,688
     - 0
     - 3,002
     - 0
     - 1,497
     - 1,900
   * - ``hbd_crc32``
     - 1,461
     - 32
     - 0
     - 228
     - 0
     - 1,499
     - 1,731
   * - ``hbd_moments``
     - 59,025
     - 9,322
     - 0
     - 8,348
     - 0
     - 615
     - 1,313
   * - ``hbd_ingress``
     - 3,882
     - 1,046
     - 0
     - 669
     - 0
     - 963
     - 1,040
   * - ``hbd_features`` (with history)
     - 101,980
     - 20,341
     - 15
     - 16,052
     - 4,213
     - 1,067
     - 1,784
   * - ``hbd_tree_lane``
     - 14,377
     - 689
     - 19
     - 1,493
     - 7,788
     - 1,379
     - 1,645
   * - ``hbd_scorer`` (16 lanes)
     - 283,600
     - 23,631
     - 322
     - 32,279
     - 126,442
     - 843
     - 983
   * - ``hbd_ensemble``
     - 30,267
     - 5,537
     - 0
     - 4,485
     - 0
     - 851
     - 1,420
   * - ``hbd_model_store``
     - 12,936
     - 2,228
     - 0
     - 1,885
     - 0
     - 719
     - 925
   * - ``hbd_recorder``
     - 14,622
     - 2,750
     - 4
     - 2,083
     - 936
     - 895
     - 1,005
   * - ``hbd_regs``
     - 11,612
     - 2,108
     - 0
     - 1,680
     - 0
     - 956
     - 1,098

The units were synthesized two at a time by their ``synth-<unit>`` targets
beside the layouts, and ``make synth-units`` then timed all 14 again from
those netlists and passed. The total negative slack is 0 at both corners in
every row. Every unit is timed alone with the 30 % port delays, so the worst
WC path of ``hbd_ingress``, ``hbd_scorer``, ``hbd_model_store`` and
``hbd_recorder`` runs from an input straight to an output and carries both
delays. At BC the paths from a flop to an output port, which hold only the
clock-to-output delay, set the figure of about 1,900 ps in the multipliers,
the divider and log2.

These rows include the maintenance queue, the registered issue flags, the
held header check and the two fixes of the release review (Design review,
Release review, rows 18 and 19). Against the unit rows run before them:

- ``hbd_scorer`` grew from 279,241 to 283,600 cells and from 22,921 to
  23,631 flops, and its WC slack went from 845 to 843 ps;
- ``hbd_tree_lane`` grew from 14,112 to 14,377 cells, and its WC slack rose
  from 1,364 to 1,379 ps;
- ``hbd_model_store`` grew from 11,733 to 12,936 cells and from 2,048 to
  2,228 flops, and its WC slack fell from 806 to 719 ps, on the path from the
  ``reg_scrub_interval`` input to the ``mnt_req_valid`` output;
- ``hbd_recorder`` grew from 14,419 to 14,622 cells, and its WC slack fell
  from 1,054 to 895 ps, on the path from the ``reg_ring_cfg_wr`` input to the
  ``rec_ring_wr`` output, which the ring fix made combinational;
- ``hbd_regs`` changed from 11,625 to 11,612 cells, and its WC slack from
  971 to 956 ps;
- ``hbd_ingress`` grew from 3,723 to 3,882 cells and from 1,014 to 1,046
  flops, and its WC slack went from 961 to 963 ps.

``hbd_moments``, ``hbd_div``, ``hbd_features``, ``hbd_ensemble`` and
``hbd_crc32`` gave exactly the counts and WC slacks of the earlier rows.

The earlier table had one multiplier row at 43 x 52, which the build does
not instantiate, and log2 at an input width of 36. The two multiplier rows
and the log2 row are now at the widths of the feature engine
(``syn/synth.mk``).

``make synth`` on the full default build at main a2c80a5, whose RTL is that
of the unit rows above, and again at main 54a292a, which has the same RTL,
gave 519,484 cells, 68,844 flops and 341 macros, with
68,088 um² of cells and 131,591 um² of macros. The worst WC setup slack is
+558 ps and the worst BC setup slack +1,098 ps, with a TNS of 0 at both
corners. The worst WC path runs from ``apb_paddr[10]`` to a counter register
of ``hbd_regs``, a path from an input that carries the 30 % port delay. The
synthesis step took 16 minutes and held 1.6 GB beside two layouts at
a2c80a5, and 30 minutes at 54a292a beside four layouts and several
simulation builds. An
earlier attempt at the same RTL was stopped by the kernel's out-of-memory
killer, while two detailed routers held most of the machine's memory.

Keeping the lane hierarchy had raised the full design from 470,416 cells in
an earlier diagnostic run, and the cause was not analysed.

Timing limits
-------------

- Timing is shown at the default parameters only. At ``TILE_MAX`` 1024 the
  moment accumulator halves grow from 26 to 28 bits (the accumulator has
  219 ps of setup slack after layout at the default build), and the divider
  grows to 94/93 bits.
- The scorer is laid out at the small build at most, so the default build's
  lane array is timed only before placement. Each level's feature-vector
  register drives the 32:1 feature multiplexer of all 16 lanes without a
  per-lane copy (about 74,000 flops would be needed, and one copy per group
  of four lanes about 18,400). The read enables and prefixes that every lane
  copies come straight from scorer flops, and their fan-out to 16 lanes has
  not been timed after placement either.

Layout
------

``make pnr`` runs the flow to the end for every unit in turn, and
``make pnr PNR_UNIT=ingress`` runs one. Each unit's work area is
``build/pnr/<unit>``, with the flow's console output in ``flow.log``. After
the flow, ``syn/pnr_sta.tcl`` is run through the flow's ``run`` target on the
final database with the extracted parasitics. It counts cells, flops and
macros, counts signal nets without a wire, and reports the worst setup and
hold slack, the total negative slack and the worst hold slack from an input
and to an output at the WC and BC corners.
``syn/pnr_summary.py`` then prints one table row per unit from that log and
the router's violation count. A unit passes when:

- every net is routed;
- the detailed router reports no violation;
- no setup or hold slack is negative at either corner.

A missing report, an unparsed line or a failed unit makes the target fail.
``make pnr-report`` tabulates units whose flow has already finished.

Recovery and removal checks of the asynchronous reset are included, because
the reset net is buffered by then. No timing exception is used.

The port minimums are those of a flop of the same clock on the other side of
the port. An input can change 30 ps after the edge, which is below the
fastest clock-to-output of a ``DFFHQNx1`` at BC (32 ps at the smallest slew
and load). An output must hold for 50 ps after the edge, the largest hold
time of any receiver in the block (the write-data pins of the register-file
macros). The clock at a port is ideal, while a unit's own flops see its
propagated clock, so every input path to a flop must be delayed by about the
unit's clock insertion delay, and hold repair buffers it. That takes more
buffers than the tool's default cap of 20 % of the instances in units whose
inputs feed many flops directly (the first ``trigger`` run stopped at
RSZ-0060 after 118 buffers), so ``syn/repair_buffers.tcl`` raises the cap
to 100 % for every timing repair of the flow. A unit laid out before these
minimums had equal minimum and maximum port delays (833 ps), under which no
hold check at a port could fail.

Floorplan settings
------------------

A setting that only one unit needs is its ``pnr_opt_<unit>`` entry in
``syn/pnr.mk``, with the reason next to it. Two units have one.
``rst_sync`` gets a larger core, and the tree lane has its macros placed by hand
(``syn/tree_lane_macros.tcl``) in a fixed die of 190.03 um x 203.04 um, with
the leaf macro against the core edge and no port on the edge behind it (see
Results).

Every pin of the ASAP7 fakeram and fakeregfile macros is on M4 at the
macro's left edge (210 pins on the 33.6 um edge of ``fakeregfile_128x64``),
and the macros block M1 to M4. The lane has 19 of them:

- At a 25 % utilization and the shared 2 um halo, the macro placer stacked
  the 15 register files in columns 4 um apart, and 12 of the 19 macros had
  their pin edge about 4 um from the back of another macro. The 2 um row cut
  around every macro leaves no rows in such a gap, so all escape routes and
  the 1,362 tie cells of the constant write-mask and data bits had to leave
  through it. The earlier run with these settings spent about 90 minutes
  in global routing without converging.
- A 10 um side halo and a 15 % utilization (a 250 um die) gave 20 um row
  channels, and global routing then converged in 16 s. The detailed router
  was stopped by the out-of-memory killer at 15.8 GB in its first iteration
  on that die, which carries 5.2 million M1 to M2 rail vias.
- The hand placement puts every macro in R0 with a row channel in front of
  its pins: four columns of register files with the small level memories on
  top of the fourth, and the leaf macro at the right. The y origins are
  multiples of 2.16 um, which keeps every pin on an M4 track and every macro
  edge on the row grid. The leaf macro's right edge meets the core edge, so
  no strip of rows is left beside it. The channels are 22 to 25 um wide in
  the 190 um die, against about 18 um in the 161 um die of the earlier runs.
- The leaf macro fills the right edge of the core, so a port on the die's
  right edge can only reach the lane's logic over the macro, where M2 and M4
  are blocked. No port is placed on that edge or on the bottom edge under
  the macro (``PLACE_PINS_ARGS``), and the 5,019 ports sit on the left, top
  and bottom edges.

Units
-----

Parameters are those the default build passes down (``PIXEL_W 16``,
``TILE_MAX 512``, ``LANES 16``, ``TREES 256``, ``DEPTH 6``, and the derived
widths below). A module that is instantiated at several widths is laid out at
its widest.

.. list-table::
   :header-rows: 1

   * - unit
     - top
     - parameters
   * - ``crc32``, ``rst_sync``, ``axi_rd``
     - ``hbd_crc32``, ``hbd_rst_sync``, ``hbd_axi_rd``
     - module defaults
   * - ``ingress``, ``recorder``, ``trigger``, ``injector``, ``regs``,
       ``model_store``, ``moments_beat``, ``tree_lane``, ``ensemble``
     - ``hbd_<unit>``
     - default build
   * - ``history``
     - ``hbd_history``
     - default build, ``PREV_AT 3``, ``MIN_AT 10``
   * - ``moments_seg``
     - ``hbd_moments_seg``
     - ``W 43`` (also used at 25 and 34)
   * - ``moments_acc``
     - ``hbd_moments_acc``
     - ``W 52``, ``IN_W 43`` (also 34/25, 43/34, 19/10)
   * - ``moments_mul``
     - ``hbd_moments_mul``
     - ``A_W 18``, ``B_W 25`` (also 9 x 25, 9 x 34)
   * - ``mul_34x52``, ``mul_43x43``
     - ``hbd_mul_wide``
     - ``A_W``, ``B_W`` as named
   * - ``div``
     - ``hbd_div``
     - ``NUM_W 88``, ``DEN_W 87``
   * - ``log2``
     - ``hbd_log2``
     - ``IN_W 34``, ``INT_W 6``, ``FRAC_W 34``
   * - ``features_adder``
     - ``hbd_features_adder``
     - ``W 88`` (also 41)
   * - ``features_flux``
     - ``hbd_features_flux``
     - default build and the feature engine's schedule offsets
   * - ``moments_small``
     - ``hbd_moments``
     - small build
   * - ``scorer_hier``, ``features_hier``
     - ``hbd_scorer``, ``hbd_features``
     - small build, hierarchical (see Hierarchical units)

``hbd_moments`` is laid out whole only at the small build, and
``hbd_features_shape``, which holds both multipliers and the divider, is
laid out only as part of the parent of ``features_hier``.

Gate level
----------

``make gates`` synthesizes the small build (``rtl/build_small.f``) with the
flow's synthesis and runs two checks on the netlist:

- Icarus, with the platform's RVT cell models, ``empty.v`` and the macro
  models in ``syn/models``, starts every flop at X, holds reset for eight
  cycles and checks for 64 cycles after release that ``trigger_o``, ``irq_o``
  and every valid, ready and response output is 0 or 1. In the same window
  it reads 24 registers and one unlisted offset over APB and checks in each
  access phase that ``apb_prdata`` is known, that ``PSLVERR`` is as
  expected and, where the build or reset fixes it, the value
  (``dv/gate/tb_reset.v``);
- Verilator runs a top-level test (``main`` unless ``GATE_TEST`` names
  another) on a flat netlist, in which Yosys has given each cell its Liberty
  function. The macros stay instances and take their models from
  ``syn/models``, as in the RTL run with ``-DHBD_ASAP7``: flattened into the
  netlist without ``proc``, a model's memory loses its writes in
  ``write_verilog``, so the flattening fails if any process is left.
  ``dv/gate/hbd_top.v`` is a parameter shell that lets ``tb_top``
  instantiate the netlist.

The bound checkers of ``dv/bind`` refer to RTL signals that the flat netlist
does not keep, so the gate-level test runs without them.

The gate-level Verilator run is two-state and zero-delay and has no bound
checkers, and X is checked only in the Icarus reset run. It takes 28 to 80
minutes on the shared machine, most of it the Verilator build of the flat
netlist, which holds about 8.6 GB, so it cannot run beside a large layout.

Results
-------

Every figure below was measured by ``make pnr`` (or ``make pnr-report`` on a
finished layout) at 2,778 ps. Slacks are in ps, and the TNS was 0 at both
corners in every row. The port hold columns give the worst hold slack of a
path from an input and of a path to an output. Each unit was laid out from the state named in the
table, and a unit whose RTL changed later is reported at that state.

.. list-table::
   :header-rows: 1

   * - unit
     - state
     - cells
     - macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - WC port hold (in / out)
     - BC port hold (in / out)
     - DRC
     - unrouted
   * - ``crc32``
     - layout d39a260
     - 1,573
     - 0
     - 1,331
     - 27.8
     - 1,669
     - 22.6
     - 27.8 / 135
     - 22.6 / 40.4
     - 0
     - 0
   * - ``ingress``
     - layout d8c2eb5
     - 8,304
     - 0
     - 768
     - 41.9
     - 957
     - 26.6
     - 41.9 / 136
     - 29.8 / 54.6
     - 0
     - 0
   * - ``recorder``
     - layout d8c2eb5
     - 30,929
     - 4
     - 32.8
     - 55.5
     - 762
     - 3.0
     - 132 / 306
     - 55.1 / 146
     - 0
     - 0
   * - ``trigger``
     - layout 2e9f03f
     - 558
     - 0
     - 1,585
     - 26.1
     - 1,786
     - 20.2
     - 26.1 / 150
     - 20.2 / 45.6
     - 0
     - 0
   * - ``axi_rd``
     - layout d39a260
     - 2,172
     - 0
     - 884
     - 24.7
     - 1,011
     - 22.9
     - 24.7 / 65.2
     - 22.9 / 22.9
     - 0
     - 0
   * - ``rst_sync``
     - layout d39a260
     - 12
     - 0
     - 1,764
     - 39.1
     - 1,861
     - 28.9
     - 39.1 / 117
     - 32.0 / 28.9
     - 0
     - 0
   * - ``moments_beat``
     - layout d8c2eb5
     - 13,322
     - 0
     - 490
     - 57.5
     - 1,297
     - 27.1
     - 103 / 221
     - 47.8 / 93.5
     - 0
     - 0
   * - ``moments_seg``
     - layout 2e9f03f
     - 1,014
     - 0
     - 1,198
     - 22.7
     - 1,596
     - 21.5
     - 22.7 / 164
     - 21.5 / 53.9
     - 0
     - 0
   * - ``moments_mul``
     - layout 2e9f03f
     - 3,011
     - 0
     - 714
     - 39.5
     - 1,386
     - 29.8
     - 39.5 / 173
     - 32.9 / 58.1
     - 0
     - 0
   * - ``features_adder``
     - layout 2e9f03f
     - 2,318
     - 0
     - 1,632
     - 32.8
     - 1,801
     - 26.5
     - 32.8 / 191
     - 26.5 / 68.6
     - 0
     - 0
   * - ``moments_acc``
     - layout d8c2eb5
     - 2,827
     - 0
     - 217
     - 30.5
     - 708
     - 27.7
     - 30.5 / 184
     - 27.7 / 76.3
     - 0
     - 0
   * - ``model_store``
     - layout d8c2eb5
     - 15,733
     - 0
     - 444
     - 86.5
     - 814
     - 36.4
     - 88.4 / 220
     - 40.3 / 93.0
     - 0
     - 0
   * - ``injector``
     - layout d8c2eb5
     - 10,348
     - 0
     - 530
     - 69.5
     - 853
     - 38.6
     - 69.5 / 201
     - 39.3 / 77.5
     - 0
     - 0
   * - ``mul_43x43``
     - layout d8c2eb5
     - 12,789
     - 0
     - 1,259
     - 63.5
     - 1,796
     - 30.1
     - 101 / 192
     - 48.5 / 77.3
     - 0
     - 0
   * - ``mul_34x52``
     - layout d8c2eb5
     - 12,575
     - 0
     - 1,162
     - 59.4
     - 1,792
     - 28.1
     - 95.8 / 200
     - 45.1 / 83.0
     - 0
     - 0
   * - ``regs``
     - layout d8c2eb5
     - 15,055
     - 0
     - 485
     - 75.4
     - 1,000
     - 32.4
     - 93.1 / 142
     - 43.1 / 55.9
     - 0
     - 0
   * - ``history``
     - layout d8c2eb5
     - 6,386
     - 15
     - 1,004
     - 83.0
     - 1,509
     - 23.2
     - 149 / 251
     - 54.1 / 114
     - 0
     - 0
   * - ``features_flux``
     - main 91c1b4d, before the port minimums
     - 26,260
     - 0
     - 681
     - 59
     - 1,688
     - 28
     - not timed
     - not timed
     - 0
     - 0
   * - ``log2``
     - main 91c1b4d, before the port minimums
     - 21,304
     - 0
     - 746
     - 54
     - 1,759
     - 23
     - not timed
     - not timed
     - 0
     - 0
   * - ``div``
     - layout 5ccf764
     - 45,339
     - 0
     - 1,169
     - 52.6
     - 1,728
     - 18.4
     - 261 / 292
     - 112 / 139
     - 0
     - 0
   * - ``ensemble``
     - layout d8c2eb5
     - 48,121
     - 0
     - 471
     - 60.0
     - 1,290
     - 30.0
     - 162 / 275
     - 68.0 / 126
     - 0
     - 0
   * - ``moments_small``
     - main a2c80a5, before the port minimums
     - 36,881
     - 0
     - 939
     - 53
     - 1,515
     - 23
     - not timed
     - not timed
     - 0
     - 0
   * - ``tree_lane``
     - layout d39a260
     - 22,532
     - 19
     - 948
     - 63.4
     - 1,367
     - 12.7
     - 263 / 380
     - 108 / 197
     - 0
     - 0

Every row passes. The rows with a layout commit as their state were laid
out from scratch with the ports' minimum delays by ``make pnr
PNR_UNIT=<unit>`` (``recorder`` in two parts, see below), two to four flows at a time with two to four threads
each, and their RTL is that of the current tree. ``ingress`` and ``regs``
were laid out after the change of their RTL that ends an open pixel frame at
an injection request and keeps an arming ``ECC_INJ`` write over the loader's
clear. The rows marked "before the port minimums" come from earlier runs at
the states named, in which every port's minimum delay equalled its maximum
of 833 ps, so no hold check at a port could fail, and their port hold is
not timed here.

Hold repair after clock-tree synthesis now delays every input path to a flop
by about the unit's clock insertion delay. It inserted 3,240 buffers in
``tree_lane``, 3,434 in ``ingress``, 1,967 in ``regs``, 2,481 in
``model_store``, 3,213 in ``history``, 16,672 in ``ensemble`` and 15,583 in
``recorder``, whose inputs feed wide registers directly, and the units grew
by about as much (``tree_lane`` from 19,321 to 22,532 cells, ``ingress``
from 4,837 to 8,304). This is the cost of an ideal clock at the ports. A
sender on the same clock tree launches later by its own insertion delay, so
a layout of the whole block would need far fewer of these buffers. Every
setup slack stays positive. The least is that of ``recorder`` (32.8 ps at
WC), whose worst path starts at an input (``reg_ring_cfg_wr``, with its
833 ps input delay) and passes 18 hold buffers on its way to a staging flop.
The next is that of ``moments_acc`` (217 ps). Every row was laid out with the 20 ps hold repair margin
(``HOLD_SLACK_MARGIN``), which keeps the register-file macros' write-data
pins, with their 50 ps hold time, clear of the hold that the detailed routes
take away.

``recorder`` with the port minimums grew from 15,521 to 30,929 cells, nearly
all of them hold buffers on its inputs, and its WC setup slack fell from
697 ps to 32.8 ps, the least of any row. Its BC hold slack of 3.0 ps is at a
register-file write-data pin. Its flow was run in two parts with two threads.
The first part was stopped in detailed routing when the session that ran it
ended, and the second ran detailed routing again from the same
global-routing database, at the same RTL and constraints. It converged in
five passes and 1 h 31 min, with a peak of 8.0 GB.

``tree_lane`` with the port minimums keeps the floorplan of its fifth run
below. Its flow took 1 h 17 min with four threads beside other layouts, and
detailed routing converged in 33 minutes with a peak of 16.5 GB, the
largest the router has held on this machine. ``ensemble`` took 1 h 22 min
with three threads, with 57 minutes of detailed routing and a peak of
12.5 GB.

The hand placement of ``tree_lane`` first passed at its fifth run, the
second at a die larger than 161 um. The earlier runs, all started from
scratch by ``make pnr-tree_lane``, went as follows:

- In a 161.28 um x 181.44 um die the first run routed every net (detailed
  routing converged in 57 minutes with a peak of 12 GB) but failed sign-off
  on a BC hold slack of -7.8 ps at the register files' write-data pins,
  which have a 50 ps hold time, and on the VSS connectivity of a 2.2 um
  strip of rows beside the leaf macro.
- The second run put the leaf macro against the core edge and repaired hold
  with the 20 ps margin (``HOLD_SLACK_MARGIN``). Global routing ended its 30
  congestion iterations with 59 overflowed edges (55 on M6). Reruns with 100
  iterations, or with ``-allow_congestion`` on the first global route, did
  not reach detailed routing, because the flow's own incremental reroutes
  refuse any overflow.
- The third run went back to the first floorplan with the core 4.2 um
  narrower, so the core ends 28 nm past the leaf macro. Global routing ended
  with 34 overflowed edges (28 on M6, 6 on M4).
- The fourth run scaled the placement to a 185.33 um x 203.04 um die, with
  every row channel widened in proportion and the leaf macro against the
  core edge. Global routing ended with 163 overflowed edges (109 on M6, 31
  on M4) and stopped the flow (GRT-0116) after 30 minutes. Every congested
  edge of its congestion report lay at x > 170 um, over the leaf macro, and
  the nets named there were ports on the die's right edge (1,233 of the
  5,019 ports), which can only reach the logic over the macro on M6.

So the overflow of the second to fourth runs came from the ports behind the
leaf macro, which the first run's strip of rows had let through. The fifth
run keeps the leaf macro against the core edge in a 190.03 um x 203.04 um
die, with channels of 22 to 25 um, and places no port on the right edge or
on the bottom edge under the macro. Global routing converged with no
overflow in 6 minutes, and detailed routing converged to zero violations in
50 minutes with a peak of 16.0 GB, which is the largest the router has held
on this machine. Its detailed router was paused twice, for 64 s in all,
while the machine was short of memory. The flow took 1 h 46 min with four
threads, beside other layouts and builds.

``moments_small`` (``hbd_moments`` whole at the small build) was laid out
from scratch at main a2c80a5 with four threads, beside the earlier ``div``
run. The two flows took 40 to 47 minutes each, with 24 to 32 minutes of
detailed routing, and ``moments_small`` peaked at 12.2 GB, so the glue logic of ``hbd_moments`` is timed after routing at the
small build, before the port minimums. Its run with the port minimums
reached detailed routing, was held there to leave memory to the scorer's
lane block and ``div``, and was then run again from its global route with
four threads. Its first detailed-routing pass ended with 8,982 violations
after about 20 minutes, and the run was stopped in the second pass when the
session's time ran out.

``div`` with the port minimums grew from 41,707 to 45,339 cells. Its flow ran
with two threads beside three other layouts and was paused for 27 minutes in
detailed routing while memory was short. Detailed routing converged in five
passes and about 1 h 18 min of running, with a peak of 13.9 GB.

``log2`` (22,205 cells after synthesis) and ``features_flux`` (27,564)
finished from the global-routing databases of an earlier run at the same
RTL, side by side with three threads each. Detailed routing took 2 h 51 min
and 2 h 49 min and eight passes, with peaks of 9.6 GB and 10.3 GB.

The detailed router's memory grows with the unit and through its first
pass. It holds 3.5 to 5 GB for the 12,000-cell units (``regs``,
``model_store``, ``recorder``) and 10 to 14 GB for the units of 20,000 to
42,000 cells above. Three flat layouts did not fit in the machine's 24 GB,
and they are no longer in ``PNR_UNITS``:

- ``features_small`` (``hbd_features`` whole at the small build, 73,032
  cells after synthesis) finished global routing with no overflow at main
  a2c80a5. Its detailed router, running alone with four threads, held
  16.5 GB at 20 % of its first pass and 21.3 GB at 70 %, and was stopped by
  the out-of-memory killer at 24.3 GB. A second run with two threads held
  the same memory at the same point (16.1 GB at 20 %) and was stopped there.
- ``scorer_small`` (``hbd_scorer`` at the small build) finished global
  routing with no overflow at main a2c80a5 (93,829 nets, WC setup slack
  832 ps, no hold violation). Its detailed router held 12.3 GB at 10 % of
  its first pass and was stopped by the out-of-memory killer at 20.5 GB.
- ``scorer_lane`` (``hbd_scorer`` with four lanes of the default build's
  shape) synthesized to 109,205 cells, larger than ``scorer_small``, and both
  of its runs were stopped in global placement.

Hierarchical units
------------------

The glue of ``hbd_features`` and ``hbd_scorer`` is laid out in the flow's
hierarchical mode instead (``BLOCKS``). A hierarchical unit has a parent
config in ``syn/<unit>/config.mk`` and one folder per block with its own
``config.mk``, each of which includes ``syn/config.mk`` and the constraint
file and adds only floorplan settings with their reasons.
``make pnr PNR_UNIT=<unit>`` builds every block to its abstract, times it
alone with ``syn/pnr_sta.tcl``, then lays out and times the parent with the
blocks placed as macros. The table has one row per block and one for the
parent, and a block passes or fails by the same rule as a flat unit.

- The abstract step writes one Liberty model per corner (``<block>_WC.lib``
  and ``<block>_BC.lib``), which the parent adds to its own corner lists,
  while the flow's block rule names a ``<block>_typ.lib``. Each parent
  config provides that file, so a finished block is never rebuilt.
- A block routes on M2 to M5 and brings its grid out on M5, so the parent's
  M6 straps reach it and the parent routes over it on M6 and M7.
- The parent's synthesis reads every block as a blackbox. A block
  instance keeps the parameters of its RTL instance, which the Liberty cell
  does not declare, so the parent's canonicalize step strips them
  (``syn/hier_params.tcl``) or retypes each instance to a master named for
  its widths (``syn/features_hier/masters.tcl``). The two multipliers of
  ``hbd_features_shape`` share one RTL module and therefore get two masters,
  each block renaming its top after synthesis (``syn/hier_rename.tcl``).

``scorer_hier`` is ``hbd_scorer`` at the small build with its lane
(``hbd_tree_lane`` at the small build, one master for the four lanes) as a
block. ``features_hier`` is ``hbd_features`` at the small build with the
divider (62/61 bits), both multipliers (24 x 36 and 30 x 30) and the flux
unit, with the log2 unit flat inside it, as blocks. The parent of
``features_hier`` holds the engine's sequencing, ``hbd_history`` with its
memories, the control FIFO and the own logic of ``hbd_features_shape``. The
two units' configs were written side by side, and they still use two
different power-grid scripts and two ways of naming masters.

The scorer's rows come from ``make pnr PNR_UNIT=scorer_hier`` with the
merged rules of ``syn/pnr.mk`` and the ports' minimum delays, at layout
791c843, timed with ``syn/pnr_sta.tcl``. It built the lane block to its
abstract, timed it alone and went on to the parent without rebuilding the
block. The feature engine's rows come from its own branch and make rules at
the RTL of main f1e5897, before the ports' minimum delays, so hold at those
blocks' ports is not shown. The merged rules have not been run for
``features_hier``, and because its parent config makes its blocks'
``_typ.lib`` links only in its own block rule, whether its parent then
rebuilds a finished block was not checked.

.. list-table::
   :header-rows: 1

   * - row
     - cells
     - macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - port hold WC
     - port hold BC
     - DRC
     - unrouted
     - state
   * - ``scorer_hier/hbd_tree_lane``
     - 14,562
     - 10
     - 1,070
     - 60.2
     - 1,408
     - 15.3
     - 120 / 277
     - 52.5 / 130
     - 0
     - 0
     - signed off, layout 791c843
   * - ``scorer_hier``
     - 45,128 after synthesis
     - 22
     -
     -
     -
     -
     -
     -
     -
     -
     - stopped in clock-tree synthesis, hold left at -255 ps WC and 12,371 buffers not placed (DPL-0036), layout 791c843
   * - ``features_hier/hbd_mul_wide_24x36``
     - 5,805
     - 0
     - 1,229
     - 64
     - 1,804
     - 30
     - not timed
     - not timed
     - 0
     - 0
     - signed off, main f1e5897, before the port minimums
   * - ``features_hier/hbd_mul_wide_30x30``
     - 6,353
     - 0
     - 1,228
     - 61
     - 1,809
     - 27
     - not timed
     - not timed
     - 0
     - 0
     - signed off, main f1e5897, before the port minimums
   * - ``features_hier/hbd_div_62_61``
     -
     - 0
     -
     -
     -
     -
     -
     -
     -
     -
     - stopped after 13 minutes of detailed routing, unfinished, main f1e5897
   * - ``features_hier/hbd_features_flux_small``
     -
     - 0
     -
     -
     -
     -
     -
     -
     -
     -
     - stopped in its third detailed-routing pass (7,096 violations left), unfinished, main f1e5897
   * - ``features_hier``
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - not run with the final blocks

Before the port minimums, the lane block's first die (116.64 um) stopped in
global routing with 222 overflowed edges where nets crossed the macro
columns near the bottom edge. The second, 138.24 um square with the macros
moved clear of the pin edges (``syn/scorer_hier/hbd_tree_lane/macros.tcl``)
and no pin on the left edge, routed with no overflow, and its detailed
router converged in 42 minutes with a peak of 8.7 GB.

The scorer's parent (371.52 um x 362.88 um, the four lanes and the 18
register files of its feature queue) was first run before the port minimums,
from a lane abstract of the lane's clock-tree stage. After clock-tree
synthesis its hold repair inserted 12,704 buffers and stopped at the flow's
buffer limit (RSZ-0060) with 7,153 endpoints still failing hold. The worst
path ran from the scorer's flop ``sc_mnt_head_wdata[120]`` into a lane's
``mnt_head_wdata`` at -393 ps WC. The clock reached the lane's ``clk`` pin
at 899 ps, 315 ps of it on one long wire to a pin near one corner of the
block, and the lane's model added 371 ps of internal clock latency.

For the present round the lane's ``clk`` pin is fixed at the middle of its
right edge (``syn/scorer_hier/hbd_tree_lane/pins.tcl``, read through
``IO_CONSTRAINTS``). That edge faces the scorer's middle rows in the R0 and
the MY lanes alike, so the four clock pins sit beside the middle rows,
symmetric about the core's centre. The parent's clock tree is built with the
flow's own CTS arguments, which keep TritonCTS's insertion-delay handling.
It reads the lane's internal latency from the ``max_clock_tree_path`` arcs
that the abstract step writes on ``clk`` and delays the register tree to
match. The 18 register files share the macros' tree with no latency of
their own, so the lanes are brought in earlier by only part of their
internal latency.

The lane block with the port minimums grew from 12,658 to 14,562 cells. Its
global routing stopped twice on a tool error in the incremental route after
hold repair (GRT-0183, heap underflow during 3D maze routing, on the same
net both times). The second attempt set ``ROUTING_LAYER_ADJUSTMENT``, which
has no effect on this platform, because the platform's ``FASTROUTE_TCL``
sets a layer adjustment of 0.25 at floorplan and the database keeps it. The
lane's global route now runs with an adjustment of 0.20, set in a pre-route
hook (``syn/scorer_hier/hbd_tree_lane/grt.tcl``), and routed past the error.
Its detailed router converged in four passes and 26 minutes with four
threads and a peak of 10.0 GB, and the whole flow, with the two failed
attempts, took 67 minutes.

The parent then started from the finished lane's abstract. After clock-tree
synthesis 3,284 endpoints failed hold, the worst at -697.5 ps WC. The worst
endpoints that the repair log names are flops that take the parent's inputs
directly, the maintenance request's spare register (``sc_mnt_spare_*``) and
the feature queue's write buffer (``wbuf_data_q``). The register
tree is delayed to match the lanes' internal latency, and the ports' minimum
delay of 30 ps asks every input path to be padded by all of it. The hold
repair inserted 29,736 buffers and stopped with -254.9 ps left at
``sc_mnt_spare_lanes[2]`` (RSZ-0064, unable to repair all hold checks within
margin), with no setup violation. Detailed placement of those buffers then
ran for about an hour and failed (DPL-0036) on 12,371 instances that it
could not place within its search window (659 of the 1,000 that the log
names are hold buffers, the rest logic and flops), so the flow stopped in clock-tree synthesis after 1 h 11 min of that step.
The parent has not reached global routing, and its router memory is still
unknown. This is the port model of `Results`_ at its worst. In a layout of
the whole block the scorer's inputs come from flops of the feature engine,
the injector and the model store on the same clock tree, which launch late
by their own insertion delay. Closing the parent needs an input budget that
carries the sender's clock latency, or a lane with less internal latency,
and neither has been tried.

The feature engine's blocks ran two at a time, gated on free memory beside
the other layouts. Both multipliers routed in under 10 minutes with peaks
of 2.3 and 2.6 GB. The flux block (24,371 cells after synthesis, log2 flat
inside it) spent about 30 minutes in its first detailed-routing pass, ended
it with 13,454 violations and held 9 GB, and the divider (27,199 cells)
started detailed routing about an hour after it. Both were stopped
unfinished when the session's time ran out, so the parent was never laid
out with final blocks. A trial of the parent with placement-stage block
abstracts (16,232 cells, a 236 um die, +1,043 ps WC setup at placement)
failed hold repair after clock-tree synthesis, because such an abstract
models the block's clock pin with 3,538 fF against about 6 fF in a finished
block, so it shows nothing about the final parent.

The gate-level runs are the steps of ``make gates`` on the small build at
main 20402f7, whose netlist has 264,797 standard cells. The reset check
passed in Icarus: all ten control outputs known for 64 cycles, and prdata
known and as expected in all 24 register reads. ``main`` on the flat
netlist passed 2,107 of 2,107 checks (and the onnx scoring 448 of 448), with
432 of 432 decisions equal to the double-precision ensemble. The run took
28 minutes, on the earlier C++ top-level testbench. Run again on the
SystemVerilog testbench at the same RTL, the reset check passed again and
``main`` passed 2,112 of 2,112 checks on the netlist, the same count as on
the RTL, with 432 of 432 decisions and 448 of 448 onnx scores. The test had failed in an earlier version of the flow (wrong
record words, ``trigger_o`` never rising) because the flattening inlined the
macro models without ``proc``, which left every macro memory without its
writes in the Verilator netlist. ``verilator_bin`` keeps about 8.6 GB while
it builds the flat netlist, and two earlier runs at this RTL were stopped
before that step to make room for the layouts.

Fast-corner arcs
----------------

The platform's fast-corner SIMPLE library (the file named ``211120`` is a
link to a ``250407`` release) gives ``XOR2`` and ``XNOR2`` (``xp5``, ``x1``,
``x2``) and ``HAxp5`` one extra arc per input to ``Y`` (or ``SN``). It is an
unconditional non-unate arc, next to the two conditional unate arcs that
the slow-corner library has as well, and each of its tables is a copy of a
table of one of the conditional arcs. OpenSTA links the netlist to the slow-corner
cells, which are read first, and maps each of their arcs to the same arc of
the fast-corner cell, so at BC the two conditional arcs are timed with
fast-corner tables and the extra arc is dropped. STA-1111 names exactly
these 14 arcs, each twice. In a one-cell check, ``report_edges`` shows two
edges from ``XOR2x1`` pin ``A`` at BC, and three when the fast-corner
library is read alone.

We measured the effect by hand on the tree lane's global-routing database
(placement-estimated parasitics), with the 1,970 worst BC paths of each
kind. The lane has 911 of these cells, and 194 of the hold paths pass
through one. Timing with the fast-corner library alone lowered the hold
slack at 62 endpoints by at most 5.5 ps and the setup slack at 194 endpoints
by at most 11.3 ps, and left both worst slacks unchanged. The smallest hold
slack of a path through these cells was 30 ps. The BC figures are therefore
slightly optimistic where such a cell is on a short path.
