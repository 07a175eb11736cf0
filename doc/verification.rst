Herberton-BDT verification notes
================================

The block is verified against one transaction-level reference model in C
(``dv/model``), written from the specification. The top-level testbench
drives the ports, feeds the model every APB write, pixel beat and memory
byte in edge order, and compares registers, records and triggers with it.
Unit testbenches with their own C references cover the wide arithmetic, the
moments, the features, the lane, the ensemble, the trigger, the model store,
the registers, the recorder and the injector. SymbiYosys proves the
invariants of the requirements at small sizes (``formal/``), ``make
coverage`` measures line and branch coverage with the cover points
(``dv/coverage/coverage.rst``), and ``make mutants`` runs the 30 deliberate
test bugs of ``dv/mutants/mutants.tsv``.

This page records what the tests and proofs leave open. Each item is listed
in one line under Known issues in the README, which points here.

Top-level testbench
-------------------

``tb_top`` (``dv/tb``, file list ``dv/tb/tb.f``) connects the DUT by name to
one interface per port group (APB4, pixel AXI4-Stream, AXI4 read, AXI4 write,
and the reset, trigger and interrupt pins), each with a clocking block. The
environment is the package ``hbd_tb_env_pkg``:

.. list-table::
   :header-rows: 1

   * - class
     - job
   * - ``hbd_apb_master``
     - register reads (compared with the model or raw), writes, writes placed
       a given number of edges after a chosen pixel beat, random ``pprot``
   * - ``hbd_pixel_driver``
     - frames and raw beat lists with idle cycles, line gaps and short, long
       or missing lines, and beats released at reset
   * - ``hbd_memory``
     - system memory behind the two AXI slave modules, with read and write
       errors, random ready and latency, channel holds and wrong ``RLAST``,
       ``RID`` and ``BID`` on request
   * - ``hbd_record_scoreboard``
     - rebuilds every record from the write port, compares it with the model
       field by field, checks its ring slot and runs the ring reader
   * - ``hbd_trigger_monitor``
     - compares ``trigger_o`` with the model's trigger windows edge by edge
       and samples ``irq_o``
   * - ``hbd_measure``
     - accuracy figures against the double-precision ensemble, and the files
       that the onnxruntime step reads after the run

The env runs one process per clock edge. It takes every sample of the edge in
a fixed order (APB completion, pixel beat, write response, records, trigger),
feeding the model as it goes, then wakes the test threads, and 1 ps later
lets the drivers and the write slave act for the next edge. A test therefore
sees the edge's samples and can change what is driven at the next edge, and a
hold or a fault it sets acts at once. The C model (``dv/model``) is reached
through DPI-C imports, with a thin C file (``dv/tb/hbd_tb_dpi.c``) for the
calls that take buffers. The scoreboard decides pass or fail, and every test
ends with ``<test>: N passed, M failed``. A cycle watchdog fails a test that
runs past its budget.

The tests are tasks of nine classes in ``dv/tb/tests`` (package
``hbd_tb_tests_pkg``), selected by ``+test``. Random draws come from one
SplitMix64 generator seeded by ``+seed``, and ``dv/tb/run.sh`` derives the
seed from the build and the test name. The cases (frames, ensembles, images
and injection vectors) are built by ``dv/tb/tb_cases.py`` from the
descriptions in ``dv/tests/cases`` before the build.

The tests were moved from an earlier C++ sequencer with every check they
made, and the check counts of the two versions were compared at every build
that each test runs at. A count that depends on
timing (the ring reader's ``RING_RD`` writes, and the waits that count a
check only when they had to wait) moves with the random stream, which the two
versions did not share, and it moved over the same range under both when the
seed was varied. With both versions drawing from one random stream in a
probe copy, the 71 tests of the small CI set gave the same logs and output
files under both.

The env is about 1.5 times slower than the C++ sequencer was (``main`` at
the small build: 12.1 to 12.7 s of CPU against 8.2 to 8.6 s), because every
waiting test thread is woken at every edge, which keeps the threads' order
fixed. Within one edge, the read slave acts before the resumed test threads
because Verilator runs plain ``always`` blocks first. The logs of all 71
tests depend on that order, and the language does not guarantee it.
``records_log()`` keeps every checked record for the whole run.

Accuracy
--------

``make accuracy`` measures 99.940 % of 21,656 tile-frames equal to the
double-precision ensemble with 13 disagreements. The 95 % interval of that
count reaches down to about 99.90 %, so the target is met with a thin
margin. LOGFLUX_A causes 5 of the 13 (COV_B 3, one each for CY_A, VARY_A,
COV_A, DCX and DCY). In several of them the threshold sits exactly on a test
tile's value, because LOGFLUX_A is a function of the integer N_A and a
quantile taken between repeated training values can land on it.

The model's own ensemble statistics use the image's integer thresholds,
because the model sees only image bytes. No figure uses them.

A threshold below -2^(23-F) is stored as -2^23 (specification, Model
image), so a floating-point scorer given the block's features disagrees with
the block at a feature sitting at -2^23. Ground tools must not produce such
thresholds, and the random ensembles never do.

Features
--------

- The tie rule of the log2 features is checked only in the feature unit
  test, at ties found with a C model of the log2 table format that is
  checked bit for bit against ``hbd_log2``. The top-level model rounds the
  exact logarithm, so it cannot check ties, and its near-tie tolerance
  (2^-11 LSB for a difference of two logarithms at F = 20) has no margin
  over the worst case that the 2^-32 bound allows.
- The 2^-32 bound of the log2 unit is measured on 718,545 inputs (both ends,
  the middle and a random point of every segment at every exponent, plus
  random inputs), not proved.
- The FRAC_B clamp at -32 cannot be reached from pixel data and is exercised
  only by made-up moments in the feature unit test.
- The stimulus of the pixel-path and feature unit tests does not change with
  the simulator seed, and the six feature mutants are judged at the default
  build of the feature unit test only.

Unit tests
----------

- The pixel-path unit test asserts reset at eight places in frames of one
  geometry (T = 64, 3 x 2 tiles) sent without gaps. It never asserts reset
  between edges e + 1 and e + 2 of a beat transferred at edge e that counts
  an event (accepted, discarding or stray), because the specification's count
  edge does not fix whether the unit has passed the event on by then. It
  drives the unit's reset directly and releases it just after an edge, as the
  top's synchronizer does, so the synchronizer is tested only at the top
  level. It also requires the unit's token, release, event and status outputs
  to be low in every reset cycle, which the specification implies only
  through the reset values of ``STATUS`` and the counters.
- The trigger unit test turns off every checker assertion during its
  stale-decision phase, because Verilator ignores the scope argument of
  ``$assertoff``, and the env test checks that the checker fires the expected
  number of times.
- The injector unit test models its neighbours from the unit boundary rules,
  so their cycle timing is approximate.
- The large build's model-store test runs the short set. It checks the scrub
  read spacing but not a full pass, and it leaves out the cases of a scrub
  rewrite taken before a load start or an uncorrectable find.

Reference model
---------------

The model bounds the scrubber rather than timing it, because tree
evaluations and loads hold its reads back by amounts the ports do not show.
Before the walk's first read after reset its place is known, so the first
find is checked to within one interval plus 64 cycles. Otherwise the ECC
counters are compared with the model's range, and the bits a find sets are
masked until the latest find that the specification allows. A lane
correction that races the scrubber's rewrite leaves ``CNT_ECC_CORR`` a
range for good (2 to 7 at the end of the small build's ``scrub`` test), so
``scrub`` would not catch uncounted scrub corrections. The hold-back bound
per scored tile and the 64-cycle tolerance of the scrub schedule were chosen
with margin and are checked only by the top-level tests passing, not
measured on the RTL. The model warns, failing the test, in three cases it
cannot predict (a swap while a READY-bank loss is undecided, a decision while
a scrub find may mark the LIVE bank corrupt, the scrubber stopped before a
planted uncorrectable word is certainly found), and no CI test reaches them.

A register read returns what the register holds in the read's setup phase
(specification, Registers). The APB master hands every read to the model
when its setup phase begins, after everything of the edge before it has been
fed, and the model keeps the register as it stands then. The read is
compared with that value when it completes. The model adds the events whose
count edge is that edge, and it leaves a ``CTRL.HIST_CLR``, ``CTRL.LOAD`` or
``CTRL.INJECT`` written at that edge out of ``STATUS``, ``LOAD_STATUS``,
``INJ_STATUS`` and the refusal bits of ``IRQ_STATUS``. A ``TS_LO`` read
latches the model's ``TS_HI``, so timestamp reads are compared once the
timestamp has been loaded. Reads right behind a command and reads on either
side of a count edge are compared too.

The model also makes some effects at once that the block makes at edges no
port fixes (specification, Count edges). It starts and ends a pixel frame at
the beat, decides it at its last beat and runs an injection whole when the
injection starts. It therefore keeps open what each of them changed: for 4
edges from a beat that starts or ends a frame, up to 4 edges past the frame's
trigger time for a decision, and for an injection until the test reports its
end. In that window:

- a counter that they counted is compared with the range from the count
  before them to the count after, and ``FRAME_NUM`` with the range over the
  frames that started;
- the ``IRQ_STATUS`` bits that they set and the bits of ``STATUS``,
  ``LOAD_STATUS``, ``INJ_STATUS``, ``MODEL_ID0``, ``MODEL_ID1`` and the live
  set that they changed are masked;
- during an injection ``REC_BUSY``, ``REC_INFLIGHT`` and ``INJ_ACTIVE`` are
  masked as well.

STATUS and the counters are therefore bounded, not predicted, during an
injection. The specification fixes no edge for an injected frame's start,
decision or records, nor for the end of the injection, and the injector also
waits for room in the record buffer and for read data, so nothing at the
ports times them. The two margins of 4 edges are our choice. The
specification bounds a decision only by the trigger time, and it says only
that ``IN_FRAME`` changes within a few cycles of the beat.

These reads are still not compared:

- polls of ``LOAD_BUSY`` and reads near the end of a load, because the model
  learns the end from the poll;
- record counters and ``REC_INFLIGHT`` near a pixel frame's record, whose
  making edge the model takes as the trigger time unless a test has measured
  it;
- reads that time the end of an injection, a load or a scrubber find from a
  measurement on a repeat (see Timing that tests measure on a repeat).

Top-level rules
---------------

A read of the specification against the top-level suite listed 195 rules
that a top-level test can check. 21 of them were then checked by no
top-level test. The ``rules_*``, ``edge_*``, ``port_*`` and ``reset_edges``
tests now check 13 of those, and ``rules2_frame_length`` checks the
valid-set rule W x H / 4 > L. That rule can be broken only at the large
build (L = 1,291), because the smallest frame has 1,024 beats, so the test
refuses 64 x 64 and 64 x 80 there and takes 68 x 76 (1,292 beats). These
are still unchecked at the top level:

- the exact scrub read spacing and a scrub rewrite dropped by a load start,
  which are not timed from the ports;
- late decisions, ``CNT_CLR`` clearing ``STATUS.TRIG_LATE`` and the count
  edge of ``CNT_TRIG_LATE``, ``IRQ_TRIG_LATE`` and ``STATUS.TRIG_LATE``,
  because no stimulus at the ports makes a pixel decision late;
- counter wrap and 32-bit frame numbers (2^32 events);
- a bank that becomes READY in the cycle in which a frame start resolves a
  pending swap, and a dropped pixel frame and an injected frame starting in
  one cycle (specification, Requests that meet and Registers), because
  neither cycle is timed at the ports;
- the edges of decision, record, load and ECC events, which the
  specification leaves open.

Count edges (specification, Count edges) are probed for every pixel-beat
event, ``CNT_TRIGGERS`` and ``IRQ_TRIGGER``, with a clear or W1C on each edge
around the count edge (``spec_clear_edge``, ``edge_swap``, ``edge_trigger``,
``edge_counters``, ``edge_irq_beats``). The rule that the last 16
persistence entries are kept whatever n is was already checked by
``spec_persist``, whose k = 4, n = 16 step triggers only by counting frames
decided under n = 3.

Timing that tests measure on a repeat
-------------------------------------

Several tests place an event from an edge they measured at the ports on an
earlier repeat of the same stimulus, so they rely on that timing repeating
exactly under a steady bus. Each checks that it did and fails when it did
not.

- The ``errors_*`` tests place read errors on the first, a middle and the
  last beat of a burst by the bursts that a clean read of the same image or
  vectors issued, so they rely on the read master splitting it the same way
  again. What the loader reads after a failing beat, and whether a load
  refused for its length reads at all, is not specified and not checked.
- ``rules_ring_rd`` and ``rules_ready_find`` measure the count edge of a
  record and of a scrubber find and take the making edge one edge earlier
  (specification, Count edges). Their first version took the count edge as
  the making edge and failed at that one edge. The block's timing was then
  written into the specification, which had left it open.
- ``rules_ready_find`` meets a scrubber find in a READY bank with a frame
  start and with a ``CTRL.LOAD`` on each edge around it.
- ``rules2_load_busy`` and ``rules2_write_response`` place a command or a
  write response from the end of a load or the making edge of a record that
  finds the buffer full. ``rules2_apply_inject`` and the RETIRING step of
  ``rules2_load_busy`` read STATUS within about 15 edges of a frame's last
  beat and rely on that frame not being decided yet, which they check
  through ``CNT_DECIDED``.

Errors and resets
-----------------

Write errors are checked with one frame record in flight at a time near a
full ring and across the wrap. A failing response that frees a ring slot
while the next record of the same band is made is not tested, because the
making edge of a tile record is not seen at the ports. Reset is asserted
during a failing load, an injection with a pending read error, a held failing
write response, an open frame in a tvalid gap and a planted fault in a READY
bank, and never inside an APB access, whose outcome the specification leaves
open near reset.

The testbench changes ``rst_n`` just after a clock edge, so a release within
the synchronizer's recovery time before an edge (specification, Reset) is
not tested. ``reset_release`` and ``reset_edges`` check the edges from r on.

A reset of the block alone while read bursts are outstanding leaves the read
master with no record of them, so ``m_axi_rready`` stays low for their beats,
and a slave that was not reset with the block stalls the next load. The
specification does not say that the AXI slaves are reset with the block, and
the testbench always resets its memory models with it.

``port_axi`` drives a wrong ``RLAST`` on purpose, so it turns off the read
checker's own ``RLAST`` check (``+rlast_free``) for its run. The top checker
ends read bursts by their length in every test.

``review_no_model`` relies on the testbench's random initial state reaching
the lane memories, which is not visible at the ports.

Cover points
------------

The saturated-tile and swap-on-last-beat cover points take the pedestal and
frame height that the ingress applied to the frame. No CI test makes a
refused apply that changes ``PEDESTAL`` or ``FRAME_H``, so this is exercised
only by applies that were taken.

Formal proofs
-------------

- The frame number that the trigger unit times is proved equal to the frame
  starts counted at the ports, and a last beat is proved never to meet a
  running timer (``formal/ingress``, at the small and default builds only).
  Its reach tasks start from states that meet the proof's invariants rather
  than from reset, because an accepted frame takes over 1,024 cycles, so
  accepts from reset are shown only by the top-level tests.
- The injector's bound of 24 pixel frames in flight is proved only in part.
  ``formal/ingress`` proves that at most 16 are ahead of the token stream.
  Frames that have sent their end token leave the ensemble within the
  latency budget of the feature engine, scorer and ensemble, which is argued,
  not proved. The proof of the injector's counts (``formal/injector``)
  therefore still assumes the bound, and the total is asserted only in
  simulation (at most 15 seen, in the small build's glitch test). The
  frames-ahead proof takes a frame end at the moments unit's decision,
  because a tile token could hide an end token under a refused geometry, and
  the moments checker's ``a_one_token`` excludes that only in simulation.
- The trigger's pulse witness (a decision in the last sample, then a pulse
  of at least three edges that ends) is searched only at the short build of
  ``formal/trigger`` (PIXEL_W 12, TILE_MAX 64, LANES 4, TREES 8, DEPTH 2,
  L = 265), where it ends at step 268 of a bounded search to depth 400. At the
  small build it ends at step 386, and that search ran past the 300 s task
  limit on a loaded machine. The trigger proof runs at the short build too,
  and the small build's other reach tasks still take the pin through a whole
  latency.
- The model store's load that waits for a RETIRING bank is shown by an
  assertion that is expected to fail under ``abc bmc3`` (step 49 of a bounded
  search to depth 64), not by a cover, because the cover search was too slow
  for the task limit on a loaded machine.
- A READY bank lost through a lane read cannot happen in the block and is
  covered only by the model-store proof, which leaves lane errors free.
- The tree lanes' context FIFO (4 entries), frame FIFO (4) and vector FIFO
  (2) and the feature engine's control FIFO (2) are large enough only because
  tiles are at least 16 cycles apart and a tile has at least 4 slots (W and T
  at least 64). This is asserted in simulation (``a_ctx_room``,
  ``a_frame_room``, ``a_vec_room``, ``a_slots_min``, ``a_ctrl_room``) and
  proved nowhere. No top-level build runs 8, 32 or 64 slots per tile, and the
  lane unit test runs 4 slots at depth 8 only in one build.

Mutation
--------

Mutant m14 in ``hbd_moments`` is proved equivalent with SymbiYosys
(``dv/mutants/m14.sby``), not with eqy or mcy. eqy at the small build did not
finish in 20 minutes, and its partition around ``sof_sent_q`` failed at the
base case because its inputs are free at the partition boundary. The proof
puts the ingress ahead of the unit and holds the live geometry to the rules
of the specification. With a refused geometry (W = 0, T = 1024) the mutant
is visible within 14 cycles of reset, so the equivalence rests on the
register block refusing such an apply. Constant X bits in the RTL are read
as 0 in the proof. mcy was not tried.

A mutant's test is stopped at its first runtime error by a watcher inside
the process group that timeout(1) makes for the test, so the runner never
signals a process number. A process that the test moves to a group of its
own is not stopped and runs to its end. The simulations of ``dv/tb/run.sh``
run under their own timeout(1) and are such processes, and no row uses that
script now.
