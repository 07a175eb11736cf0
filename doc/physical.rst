Herberton-BDT physical implementation
=====================================

The block is laid out with the stock OpenROAD flow on ASAP7 at the 360 MHz
core clock. The full default build has about 470,000 cells and 341 macros,
which is far beyond what the flow routes on our machines, so we lay it out
unit by unit. Every unit uses the same configuration (``syn/config.mk``) and
the same constraints (``syn/constraint.sdc``), which put a 2,778 ps clock on
``clk`` and input and output delays of 30 % of the period on every other
port. The three largest units are split into their sub-units, and the scorer
is laid out at the small build only.

Layout
------

``make pnr`` runs the flow to the end for every unit in turn, and
``make pnr PNR_UNIT=ingress`` runs one. Each unit's work area is
``build/pnr/<unit>``, with the flow's console output in ``flow.log``. After
the flow, ``syn/pnr_sta.tcl`` is run through the flow's ``run`` target on the
final database with the extracted parasitics. It counts cells, flops and
macros, counts signal nets without a wire, and reports the worst setup and
hold slack and the total negative slack at the WC and BC corners.
``syn/pnr_summary.py`` then prints one table row per unit from that log and
the router's violation count. A unit passes when:

- every net is routed;
- the detailed router reports no violation;
- no setup or hold slack is negative at either corner.

A missing report, an unparsed line or a failed unit makes the target fail.
``make pnr-report`` tabulates units whose flow has already finished.

Recovery and removal checks of the asynchronous reset are included, because
the reset net is buffered by then. No timing exception is used.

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
   * - ``scorer_small``
     - ``hbd_scorer``
     - small build

``hbd_moments`` and ``hbd_features`` are not laid out whole, and neither is
``hbd_features_shape``, which holds both multipliers and the divider. Their
own glue logic (the fold pipeline, the band accumulators, the feature
schedule) is therefore not laid out.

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

Results
-------

Every figure below was measured by ``make pnr`` (or ``make pnr-report`` on a
finished layout) at 2,778 ps. Slacks are in ps, and the TNS was 0 at both
corners in every row. Each unit was laid out from the state named in the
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
     - DRC
     - unrouted
   * - ``crc32``
     - main 6cc11af
     - 1,572
     - 0
     - 1,333
     - 176
     - 1,670
     - 77
     - 0
     - 0
   * - ``ingress``
     - main 6cc11af
     - 4,641
     - 0
     - 899
     - 57
     - 1,016
     - 29
     - 0
     - 0
   * - ``recorder``
     - main 6cc11af
     - 15,312
     - 4
     - 797
     - 72
     - 1,374
     - 1.5
     - 0
     - 0
   * - ``trigger``
     - main b040b76
     - 440
     - 0
     - 1,585
     - 99
     - 1,785
     - 44
     - 0
     - 0
   * - ``axi_rd``
     - wip/inj 41f7758
     - 1,380
     - 0
     - 906
     - 101
     - 1,021
     - 46
     - 0
     - 0
   * - ``rst_sync``
     - main e1bfa76
     - 9
     - 0
     - 1,764
     - 73
     - 1,861
     - 34
     - 0
     - 0
   * - ``moments_beat``
     - main e1bfa76
     - 12,532
     - 0
     - 667
     - 57
     - 1,378
     - 27
     - 0
     - 0
   * - ``moments_seg``
     - main e1bfa76
     - 991
     - 0
     - 1,198
     - 116
     - 1,594
     - 56
     - 0
     - 0
   * - ``moments_mul``
     - main e1bfa76
     - 2,992
     - 0
     - 740
     - 62
     - 1,393
     - 30
     - 0
     - 0
   * - ``features_adder``
     - main e1bfa76
     - 1,621
     - 0
     - 1,656
     - 60
     - 1,809
     - 28
     - 0
     - 0
   * - ``moments_acc``
     - main e1bfa76
     - 2,620
     - 0
     - 219
     - 104
     - 703
     - 52
     - 0
     - 0
   * - ``model_store``
     - main a9653eb
     - 12,165
     - 0
     - 288
     - 83
     - 748
     - 35
     - 0
     - 0
   * - ``regs``
     - main a9653eb
     - 12,379
     - 0
     - 829
     - 82
     - 1,061
     - 35
     - 0
     - 0

Every row passes. The worst setup path of most units is the recovery check
from ``rst_n`` to an asynchronous set or reset pin. In ``moments_acc`` it is
the combinational path from the ``f4_col`` inputs to the ``f4_sum`` outputs,
which carries both port delays because the unit is laid out alone.

The ``model_store`` row is the state before the load start was registered
ahead of the scrubber, and the ``regs`` row the state before the count-edge
registers. Its worst WC setup path is the recovery check from
``rst_n`` to an asynchronous set pin of the loader's CRC register.

The other units were not laid out. ``tree_lane`` reached global routing and
was stopped while the router was still removing overflow, after more than 30
congestion iterations and about 90 minutes, with the ``clk`` non-default rule
dropped to relieve congestion. ``injector``, ``history``, both
multipliers, ``div``, ``log2``, ``features_flux``, ``ensemble`` and
``scorer_small`` did not start. The units of ``hbd_moments`` and
``hbd_features`` that are laid out do not cover their glue logic.

The gate-level runs are the steps of ``make gates`` on the small build at
wip/gate 3545371, whose netlist has 259,595 standard cells. The reset check
passed in Icarus: all ten control outputs known for 64 cycles, and prdata
known and as expected in all 24 register reads. ``main`` on the flat
netlist passed 2105 of 2105 checks (and the onnx scoring 448 of 448), with
a log identical to that of the RTL with ``-DHBD_ASAP7`` at the same seed;
``smoke``, run by hand on the same build, passed 257 of 257. The test had
failed before (wrong record words, ``trigger_o`` never rising) because the
flattening inlined the macro models without ``proc``, which left every
macro memory without its writes in the Verilator netlist. The run took
80 minutes on the loaded shared machine: synthesis 18, Icarus 2,
flattening 2, the Verilator build 54 (``verilator_bin`` keeps about 8 GB
while its C++ compiles) and ``main`` 4.

The ASAP7 fast-corner library has timing arcs on its XOR, XNOR and half-adder
cells that the slow-corner library lacks, and OpenSTA warns (STA-1111) for
each. How the BC figures treat those arcs was not checked.
