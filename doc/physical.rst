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
  and every valid, ready and response output is 0 or 1
  (``dv/gate/tb_reset.v``);
- Verilator runs the top-level ``main`` test on a flat netlist, in which
  Yosys has given each cell its Liberty function. ``dv/gate/hbd_top.v`` is a
  parameter shell that lets ``tb_top`` instantiate the netlist.

The bound checkers of ``dv/bind`` refer to RTL signals that the flat netlist
does not keep, so the gate-level test runs without them.
