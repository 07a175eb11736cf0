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

The tests are tasks of ten classes in ``dv/tb/tests`` (package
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
- The stimulus of the pixel-path and feature unit tests follows ``+seed``
  (``SEED`` in their ``run.sh``, 1 when unset), apart from the simulator's
  random initial state, which stays on ``+verilator+seed+1``. CI runs seed 1
  only, and the other seeds that were run are listed under Unit tests.
- The six feature mutants are judged at the default build of the feature unit
  test only.

Unit tests
----------

- The pixel-path unit test asserts reset at 14 places in each of two
  geometries. The first (T = 64, 3 x 2 tiles, last band ending on the frame's
  last line) is sent without gaps. The second has lines below the grid
  (T = 128 with 2 x 2 tiles, or T = 64 with 4 x 3 tiles at the small build)
  and is sent with ``tvalid`` gaps before 20 % of its beats. The beats from
  the planned one to the reset go without gaps, so each place is met exactly
  in both, and one place puts the reset in a gap of four idle cycles. After
  every reset a 192 x 132 frame (2 x 2 tiles at T = 64 off the origin) and a
  random frame up to 128 square must come out exact and unflagged.
- Five places in each geometry put the reset between edges e + 1 and e + 2
  of a beat transferred at edge e that counts an event (an accepted last
  beat, a short, long or missing line and a stray beat). The event's count
  edge e + 2 then falls in reset, so the unit may or may not have passed it
  on. The model takes either outcome for exactly that event, requires every
  other event to have been passed on at the reset, and counts the outcomes.
  Each cause is met once just after edge e + 1 and once in mid-cycle. In
  every run of seeds 1 to 6 the unit had not passed the event on at any of
  the 10 such resets of a suite, so the other outcome is accepted but has
  never been seen.
- The test drives the unit's reset directly and releases it just after an
  edge, as the top's synchronizer does, so the synchronizer is tested only at
  the top level. It also requires the unit's token, release, event and
  status outputs to be low in every reset cycle, which the specification
  implies only through the reset values of ``STATUS`` and the counters.
- In its stale-decision phase the trigger unit test clears the checker's
  ``chk_decision_rules_on``, which turns off the three rules that the stale
  decisions break on purpose (``a_decision_timed``, ``a_decision_in_time``
  and ``a_decision_frame``). In a probe copy of the test with the switch left
  on, they fired 24, 72 and 36 times there at the default build, and no other
  rule fired. The pin, width, event and late-report rules stay on.
  Verilator ignores the scope argument of ``$assertoff``, which is why the
  switch is a variable of the checker. The env test checks that the checker
  fires the expected number of times.
- ``dv/unit/trigger/run.sh planted`` applies the deliberate test bug below to
  a copy of ``hbd_trigger.v`` and checks that rules left on fire in the stale
  phase, none fires outside it and none of the three switched-off rules
  fires. It is not part of CI.

  .. list-table::
     :header-rows: 1

     * - file
       - old text
       - new text
       - result (default build, seed 1)
     * - ``rtl/hbd_trigger.v``
       - ``wire trg_own = (dec_frame == trg_frame_q);``
       - ``wire trg_own = 1'b1;``
       - the testbench fails, and ``a_pulse_not_long`` (886 times),
         ``a_pulse_width`` (24), ``a_rise_exact`` (15) and ``a_late_event``
         (12) fire, every one in the stale phase

- Seeds 2 to 6 were run once each, outside CI, with ``+seed`` on the
  binaries that ``dv/unit/moments/run.sh`` and ``dv/unit/features/run.sh``
  had built. Every run passed with no assertion failure. The feature test
  makes one check per token, so its count does not move with the seed, while
  its tile kinds, history depths and feature values do. The pixel-path counts
  are the sums of its four runs (default, large, large with the default suite
  and small).

  .. list-table::
     :header-rows: 1

     * - seed
       - pixel path (``moments``)
       - features (``features``)
     * - 1 (CI)
       - 5,533 passed, 0 failed
       - 6,948 passed, 0 failed
     * - 2
       - 5,616 passed, 0 failed
       - 6,948 passed, 0 failed
     * - 3
       - 5,530 passed, 0 failed
       - 6,948 passed, 0 failed
     * - 4
       - 5,383 passed, 0 failed
       - 6,948 passed, 0 failed
     * - 5
       - 5,464 passed, 0 failed
       - 6,948 passed, 0 failed
     * - 6
       - 5,171 passed, 0 failed
       - 6,948 passed, 0 failed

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

A second read took the control sections of the specification (Model store
to Requests that meet) sentence by sentence against the top-level tests and
the model. Most of their rules were checked, several only at one value away
from a limit. The rules below were checked by no top-level test, or only
weakly, and the ``rules4_*`` tests now check them, each against the model
and with its own expected values worked out in the test:

.. list-table::
   :header-rows: 1

   * - rule (specification section)
     - what was missing
     - test
   * - ``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, and a W1C honors
       its byte strobes (Interrupts, Registers)
     - ``irq_o`` was compared with one source only (``INJ_ERR``), and no W1C
       had a partial strobe
     - ``rules4_irq_sources``: 15 sources raised at once, each enabled alone,
       W1C by byte and bit
   * - node and leaf words (Model image)
     - thresholds only from trained ranges, never at -2^23 or 2^23 - 1,
       never in slots 25 to 31, leaves well inside 16 bits, no leaf of a
       class at or above the header's class count
     - ``rules4_tree_limits``: 60 stumps on injected vectors, leaf sums over
       every tree on bases at both ends of 24 bits
   * - the 64-bit timestamp and ``CTRL.TS_LOAD`` next to a ``tuser`` beat
       (Registers)
     - no load near 2^64, no load on or beside a frame start
     - ``rules4_timestamp_wrap``
   * - ``RECORD_MODE`` comes from the frame's own set (Records)
     - modes changed only between settled frames
     - ``rules4_record_mode``: back-to-back frames, each with its own mode
   * - a pending swap waits for a READY bank, and a load into a READY bank
       overwrites it (Model store)
     - no swap pending while the READY bank is reloaded by a load that fails
     - ``rules4_swap_failed_load``
   * - a frame holds its bank until it is discarded (Model store, Read
       errors)
     - no discarded or aborted frame held a bank that a swap then retired
     - ``rules4_discard_release``: missing line after three bands, short
       line before the first, injection aborted on its third vector
   * - an uncorrectable word in a LIVE bank is found on every pass, and the
       walk visits the other bank when it is scrubbed (Model store)
     - the scrubber never ran over a LIVE bank with such a word
     - ``rules4_scrub_repeat``: finds W x ``SCRUB_INT`` apart with one bank
       scrubbed and 2 x W x ``SCRUB_INT`` with two, and each counted
   * - ``ECC_INJ_WORD`` names a body word in all 24 bits (Model image)
     - only W - 1 and W were tried, so a compare on the low bits alone would
       pass
     - ``rules4_ecc_word_alias``

``rules4_scrub_repeat`` measures the finds by polling ``IRQ_ECC_UNCORR``
every two edges, so it checks the pass time to within three cycles rather
than the spacing of single reads, and it runs only without traffic.

Deliberate test bugs were applied to copies of the RTL (never to the
product) and the small build of each copy was run against the tests below.
Copy A held the first three bugs together and copy B the last two, so
record mismatches from the other bugs of a copy also appear in its logs.
These are deliberate test bugs, not findings:

.. list-table::
   :header-rows: 1

   * - file
     - old text
     - new text
     - result (small build)
   * - ``rtl/hbd_regs_control.v``
     - ``|(irq_status_next & irq_enable_next)``
     - ``|(irq_status_next[14:0] & irq_enable_next[14:0])``
     - ``rules4_irq_sources`` fails (``irq_o`` 0 with only bit 15
       enabled), and ``a_irq_level`` fires
   * - ``rtl/hbd_loader.v``
     - ``({2'b00, body_q} == inj_word[23:2])``
     - ``(body_q[13:0] == inj_word[15:2])``
     - ``rules4_ecc_word_alias`` fails from ``ECC_INJ_WORD`` 0x010003 on
   * - ``rtl/hbd_lane_level.v``
     - ``$signed(lv_feat_s2) > $signed(lv_thr_s2)``
     - ``lv_feat_s2 > lv_thr_s2``
     - ``rules4_tree_limits`` fails on its own scores
   * - ``rtl/hbd_model_store.v``
     - ``sof_req && reg_swap_pend && ready_any``
     - ``sof_req && reg_swap_pend``
     - ``rules4_swap_failed_load`` fails on its own checks (the frames
       during and after the failed load lose the LIVE model and the swap)
   * - ``rtl/hbd_model_store.v``
     - ``mom_release_valid && mom_release_bank_valid && (mom_release_bank == b)``
     - ``1'b0``
     - ``rules4_discard_release`` fails, but through the bound checker
       (``hbd_model_store_checker``: the bank's frame count differs from
       the frames seen), whose errors stop the run at Verilator's error
       limit before the test's own bank checks are reached

No bug was planted for ``rules4_record_mode``, ``rules4_timestamp_wrap``
or ``rules4_scrub_repeat``. A recorder that took the live record mode, a
timestamp that saturated, or a scrubber that reported a LIVE bank's word
once would fail their checks by the reasoning above, which no copy
confirmed.

The read also found outcomes that the specification leaves open, so no test
can check them: a node word with bits 31:29 set or a leaf word with bits
31:18 set, a ``RING_RD`` write of a value at or above ``RING_SIZE``, and a
ring whose last slot lies past 2^32.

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
write response, an open frame in a tvalid gap, a planted fault in a READY
bank and inside APB accesses.

``reset_apb`` lets ``rst_n`` fall at a random point of the setup or the
access phase of a read or a write of ``CTRL``, ``IRQ_STATUS``, ``RING_BASE``
or ``RING_SIZE``. It runs 48 trials, six of them in mid-frame with a model
live. The trial's master is reset with the block and drops the access, holds
the access through the reset, or drops it and starts it again to complete
between edges r and r + 4. The access is driven on the pins by the test, 1
ps after the env's idle drive. A trial passes when:

- a write that never completes is not made;
- a write that completes before edge r + 3, whose outcome the specification
  leaves open (specification, Reset), is either made whole or not made. The
  test counts both, and it takes "not specified" to exclude a partial write;
- an access that completes from r + 3 on behaves as usual;
- after the release every register reads its reset value, ``irq_o``,
  ``trigger_o``, ``m_axi_awvalid`` and ``m_axi_wvalid`` are low,
  ``s_axis_tready`` is high, ``pready`` is high in every access phase and
  ``PSLVERR`` follows the model, also for an unlisted offset and a write to
  ``ID``;
- two frames after the trials are scored and recorded as the model says.

At the small build the registers showed none of the 12 writes that
completed before r + 3 (some, such as a W1C right after reset, change
nothing either way). At the default build one of 12 was made, a
``RING_BASE`` write at edge r + 2. ``pready`` was high in all 16 (small)
and 13 (default) access phases that a master held through a reset. The
block has no wait states, so an access phase with ``pready`` low never
occurs and is not tested. The specification does not say what ``pready`` is
during reset.

The env can move the fall and the rise of ``rst_n`` to a given number of
picoseconds ahead of the edge at which they act (``reset_offsets``). The
specification gives no recovery time for the synchronizer, so
``reset_late_release`` takes the window from the layout constraints, which
time ``rst_n`` as an input that arrives 30 % of the period after an edge. A
rise at least 1,945 ps ahead of an edge is therefore outside the window and
makes that edge r. A rise closer to the edge may be inside it, and the
Reset section then lets that edge or the next one be r. The test releases
at 15 offsets from 0 ps (on the edge) to 2,777 ps. Twelve beats driven from
the nominal edge r tell the two cases apart, because only the beats from
edge r + 2 count as stray. Outside the window the count must be exact, a
tuser beat at r + 2 must start a frame and an APB read must complete at
r + 3. The fall comes 1 ps to 2,775 ps ahead of an edge, in mid-frame, during
a trigger pulse of 255 cycles and with a decision and records in flight,
and ``irq_o``, ``trigger_o``, ``s_axis_tready``, ``m_axi_awvalid`` and
``m_axi_wvalid`` are checked 1 ps after it.

These are still not tested:

- the next-edge case of the recovery rule. The RTL simulation has no
  recovery time, so every rise, the one on the edge included, made that
  edge r. A gate-level run with timing would be needed;
- a pulse of ``rst_n`` so short that no edge samples it low, because the env
  asserts reset for whole edges;
- the read master's outputs during reset, because the env has no handle on
  the AXI read port.

``reset_with`` sets its early beat and APB flags only after the first edge
in reset. After a reset of one edge its release beats therefore start at
edge r + 4 and its first access completes at r + 5, and the flags act at the
next reset instead. The tests that use them reset for two edges or more.

``reset_release`` and ``reset_edges`` check the edges from r on.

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
- The four FIFOs of the scoring path are proved to have room for every push
  and data for every pop, unbounded by k-induction, in ``formal/features``,
  ``formal/scorer`` and ``formal/ensemble_fifo``. Each proof also bounds the
  FIFO's level, and a reach task shows that the bound is met, so no proof is
  vacuous. They run at the small and default builds and at a four-slot build
  (PIXEL_W 12, TILE_MAX 64, LANES 16, TREES 64, DEPTH 4). The middle and
  large builds were not run.

.. list-table::
   :header-rows: 1

   * - FIFO (depth)
     - unit, proof
     - assertions
     - level proved and reached
   * - control FIFO (2)
     - ``hbd_features``, ``formal/features``
     - ``a_ctrl_room``, ``a_ctrl_pop``
     - 2 (full), reached at step 3
   * - context FIFO (4)
     - ``hbd_scorer``, ``formal/scorer``
     - ``a_ctx_room``, ``a_ctx_present``
     - 1 at small (step 3), 2 at default (step 21); at four slots at most
       3, and 2 reached (step 9)
   * - frame FIFO (4)
     - ``hbd_ensemble``, ``formal/ensemble_fifo``
     - ``a_frame_room``, ``a_frame_present``
     - 2, reached at step 20
   * - vector FIFO (2)
     - ``hbd_ensemble``, ``formal/ensemble_fifo``
     - ``a_vec_room``, ``a_vec_present``
     - 1 at 16 slots (step 18), 2 at four slots (step 10)

- The harnesses drive each unit's input under these rules, each stated in
  the harness with the specification rule it comes from:

  - tile tokens at least 16 cycles apart, because a tile is at least 64
    pixels wide (specification, Geometry). The feature-engine and scorer
    harnesses take it, and none of the proofs above depends on it;
  - at the feature engine, any three consecutive control tokens at least 79
    cycles apart, the engine's latency. A frame carries one start and one
    end token and spans at least T lines of W/4 beats, so the geometry rules
    give about 1,024 cycles. ``reach_short_gap_small`` cuts the rule to 78
    cycles, and the room check then fails at step 79, when a third token
    arrives in the cycle in which the first leaves;
  - at the scorer, each frame enters whole through one of the two streams,
    and the stream changes only while the scorer holds no token
    (specification, Feature injection). A frame without tiles, an injection
    aborted before its first vector, is followed by nothing until the scorer
    is empty (specification, Read errors). The injector holds a token until
    it is taken;
  - at the ensemble, every tile brings exactly TREES / LANES slot results,
    at least 4 by the build rules (specification, Build parameters), with
    gaps anywhere in the stream, and the same rule for a frame without
    tiles.

- The scorer proof assumes that the feature stream never meets a full
  feature queue. That bound (``a_ft_room``) rests on the band structure of
  the pixel path and is still checked only in simulation.
- The context FIFO bound follows from the slot count alone: a SOF issues at
  least TREES / LANES + 2 cycles after the previous one, or once a frame
  without tiles has left the lanes, and a SOF stays 3 (DEPTH + 1) cycles in
  the lanes. With 4 slots and DEPTH 7 or 8 that argument lets a SOF issue
  while four are in the lanes, so the FIFO's room there rests on the
  16-cycle tile spacing, which the proof's invariants do not use. Those
  builds are not proved, and neither is a fullest level of 3 at the
  four-slot build, whose search did not end within the task limit.
- ``a_slots_min`` is a build check that guards the vector copy-down of the
  lanes. The scorer proof also proves ``a_vec_tile``: every level group
  compares each slot with the vector of that slot's own tile. The harness
  writes a running count into each tile's index and vector to tell tiles
  apart. This is proved at 16 slots (small and default) and at 4 slots.
- The feature-engine proof reads the whole unit, and only the control-token
  path is in the cone of its assertions. The scorer proof reads the tree
  lanes as black boxes and removes them, because no checked register
  depends on them, and it leaves the maintenance port idle. yices did not
  close the scorer's induction step within the task limit, and bitwuzla
  closes it in seconds.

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

CI run time
-----------

``make ci`` starts its parts under one ``make -j`` with the number of cores
(``.ci/run``), and each part keeps its own pool: ``TB_JOBS=4`` compile jobs
and tests for each top-level set, ``COVERAGE_JOBS=3``, ``MUTANT_JOBS=3`` and
``FORMAL_JOBS=2``. Verilator groups the C++ of a build into as many files as
its ``-j`` value, so a top-level build compiles at most ``TB_JOBS`` files at
once and its largest file sets the build's wall time.

The default and small top-level sets run once, on a model built with
coverage (``TB_COVERAGE=1``, see the code coverage notes), and that model
leaves the testbench's own code uninstrumented. The unit half of the coverage
flow runs beside them as ``coverage_units``, and the coverage report follows
both sets. The chain that bounds the run is therefore the default set's
coverage build, its tests and the report. The four top-level parts start
first, together with the unit coverage, the mutants and the first unit tests.

Before this arrangement, the last full run took 2,857 s on the loaded machine
with 208 minutes of user CPU, and 36 minutes in CI on a clean clone. Six top-level models were built at once (four
for ``make test`` at ``-j 4`` and two for coverage at ``-j 3``), and the
default and small sets were simulated twice. Its parts, from their logs:

.. list-table::
   :header-rows: 1

   * - part
     - start
     - wall time
   * - ``coverage``
     - 0 s
     - 2,852 s: builds 2,256 s (the default and small top-level builds
       2,125 s and 1,937 s), runs 585 s
   * - ``top_default``
     - 0 s
     - 2,078 s, of which the build 1,716 s
   * - ``mutants``
     - 0 s
     - 1,863 s
   * - ``top_middle``
     - 0 s
     - 1,771 s, of which the build 1,726 s
   * - ``top_small``
     - 0 s
     - 1,613 s, of which the build 1,358 s
   * - ``top_large``
     - 0 s
     - 1,296 s, of which the build 1,172 s
   * - ``wrappers``, ``mul_wide``
     - 0 s
     - 452 s, 261 s
   * - other unit tests, lint, ``elab``, ``formal``
     - 305 s to 2,122 s
     - 8 s to 319 s each

The simulations of that run took 873 s of CPU for the default set and 349 s
for the small set, and 1,149 s and 423 s again under coverage (Verilator's
own figures, summed over the 71 tests of each set).

We measured the parts that changed one at a time with ``TB_JOBS=2``, on the
shared machine at a load average of 12 to 25, so the wall times are long and
the CPU times are the figures to compare. CPU is user plus system time of the
whole script, and simulation CPU is Verilator's own figure summed over the
71 tests.

.. list-table::
   :header-rows: 1

   * - run
     - wall time
     - CPU
   * - small top-level build without coverage, as ``make test`` builds it
     - 385 s
     - 512 s (C++ compile 498 s)
   * - ``TB_COVERAGE=1 dv/tb/run.sh small``, testbench instrumented
     - 2,705 s
     - 1,480 s (simulation 381 s)
   * - ``TB_COVERAGE=1 dv/tb/run.sh small``, testbench not instrumented
     - 1,586 s
     - 1,317 s (C++ compile 841 s, simulation 440 s)
   * - ``TB_COVERAGE=1 dv/tb/run.sh default``, testbench not instrumented
     - 1,407 s, of which 579 s for the last two compiles of the build
     - 1,376 s (simulation 1,021 s), and 437 s of compiles kept from the
       first attempt
   * - ``dv/coverage/run.sh report`` on both sets and the unit runs
     - 8 s
     - 8 s

Both small runs passed 71 of 71 tests with the same check counts. Under
coverage the small set's simulations take about 1.45 times the CPU of the
plain model with the testbench instrumented (``main``, ``accuracy`` and
``stress`` run back to back: 9.5 s against 14.2 s, 31.0 s against 45.6 s,
26.3 s against 36.0 s), and 1.3 to 1.5 times with it left out (13.0 s
against 16.7 s, 36.6 s against 50.4 s, 34.0 s against 50.4 s, at a higher
load). The simulation gain of leaving the testbench out is therefore within
the noise of the shared machine, and the simulation sums of the two small
runs differ for the same reason. The build gain is clear: the C++ compile
took about 1,060 s with the testbench instrumented (the script's CPU less
its simulations and about 40 s of Python) against 841 s without.

The first attempt at the default set was stopped when the kernel's
out-of-memory killer ended its largest compile (1.5 GB resident) while
layouts held most of the machine's memory. The second attempt reused the
objects that the first had finished, so the default build has no single wall
time. Its compiles took 760 s of CPU over the two attempts, the largest
(the group holding the root module and most test classes) 319 s. The default
set passed 71 of 71 tests. The report step merged the unit runs of the last
full run (same RTL, checkers and unit testbenches) with both sets and closed
with ``223 passed, 0 failed``, with the same line, branch and cover-point
figures as that run (3,520 of 3,520 lines, 2,074 of 2,075 branches, every
cover point hit as often as before). Before both sets had data, it failed
every run of the missing set, as it should.

Coverage costs most in the build. Every coverage point is registered by one
function in one file (``_configure_coverage``, 9,398 calls at the small
build), which is compiled at ``-O2`` with the rest and took 247 s of the
small build's 328 s of cold (``__Slow``) code, against 26 s for all cold code
without coverage. Grouping cannot split that file, so it bounds the coverage
build at any ``TB_JOBS``.

Sharing the two sets removes the plain default and small builds (512 s of
CPU measured at the small build, about 650 s expected at the default build
from the old run's build times), their plain simulations (1,222 s) and the
instrumentation of the testbench (about 220 s of compile at the small
build), which is 45 to 50 of the 208 CPU minutes.

``.ci/run`` on a clean clone with an empty HOME then took 1,622 s (27
minutes) of wall time and 168 minutes of user CPU, on a machine that ran
layouts for its first 10 minutes and nothing else after them. Every part
passed (8,302,208 checks, 73 top-level tests each at the default and small
builds, 5 middle, 6 large, 49 formal tasks). The default set was the last
part to finish, at 1,595 s, followed by the small set (1,493 s), the mutants
(1,199 s) and the unit half of coverage (1,123 s). The middle and large sets
took 795 s and 830 s and the formal tasks 223 s.

The four top-level parts still compile side by side at four jobs each. At
``TB_JOBS=2`` the largest compile held 1.5 GB, so a machine whose memory is
mostly taken, as ours is by layouts, can lose a compile to the kernel's
out-of-memory killer, which fails that part. The old flow ran six such
builds at once.

Two more cuts were found and are not applied:

- The cold code of a coverage build (``OPT_SLOW``) can be compiled at
  ``-O0``, because it holds only construction, coverage registration, time-0
  settling and final code. Its effect on the coverage build has not been
  measured yet, so the change is left for a later run.
- The unit tests of ``make test`` and the unit half of the coverage flow
  build the same testbenches twice, once plain and once with coverage. They
  could share one coverage build as the top-level sets do, but the unit
  coverage builds differ from the test scripts in ``-j``, output splitting
  and ``-O`` level, so the scripts would have to be merged first.
