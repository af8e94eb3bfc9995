.. =============================================================================
.. known_issues.rst : failing tests, missed targets and open work
.. =============================================================================

============
Known Issues
============

.. sectnum::

This is the one list of the block's failing tests, missed targets, unbuilt
features and known weaknesses. A failing test named here stays in its list,
marked ``known`` (or ``known-verilator`` for a failure in Verilator runs
only), so its failure is reported but does not fail the run.

Failing tests
=============

No test of ``make test`` fails. Seven tests of ``make measure`` fail and are
marked ``known``, as listed below. All seven are ghost measurement points
whose scene is heavier than the throughput target allows, and each has a
variant with one retroreflector a bank (``_spread``) that meets every
target.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Failure and reason
   * - ``top_meas_gr_b128_w0_p450_s16``, seed 1
     - At 1 MHz the router discards one pixel-shot of pixel 113, so one
       event drop is counted and 9 fields differ from the transaction model,
       which in the measurement test does not replay the router's admission
       and predicts no discard. Every retroreflector of the ghost scene (every
       16th pixel from pixel 9) lies in bank 1, and four of them arrive
       together, 64 events on one bank beside the 64-event burst of pixel 17
       in the same bank. The scene has about 9 events a pixel-shot on
       average, above the 8 of the throughput target. Seed 2 and the
       interleaved point pass.
   * - ``top_meas_gr_b512_w0_s1024``, ``top_meas_gr_b512_w0_f3_s1024``,
       ``top_meas_gr_b128_w0_p450_s1024``, ``top_meas_gr_il_b512_w0_s1024``,
       ``top_meas_gr_il_b512_w0_f3_s1024``,
       ``top_meas_gr_il_b128_w0_p450_s1024``
     - The same scene with 1,024 shots: the router discards pixel-shots of
       bank 1 (pixels 1 and 25 at 512 bins of 1 ns), or at 1 MHz in the
       interleaved run loses 13 events of pixel 1 to port overruns, the
       model predicts neither, and the fine dumps, discard flags and
       out-of-window totals of those pixels differ. The points at 512 bins of 2 ns and 246 bins
       of 8 ns pass with the same scene.

Missed targets
==============

The targets below are missed or not yet measured. Each figure names the make
target that measured it.

.. list-table:: Missed targets
   :header-rows: 1
   :widths: 26 18 56

   * - Target
     - Best figure
     - Measured by, and reason
   * - Layout of the whole block
     - by unit only
     - ``make pnr``. The block is laid out unit by unit, and the top-level
       glue of ``mlh_top`` is in no unit. The zoom controller, the
       crossbar, the readout sequencer, the router (16-copy marker lines)
       and the coincidence marker (32 copies) are laid out at reduced
       sizes. One marker with the full 240-copy line is laid out alone
       (``make pnr UNIT=mlh_coinc COINC_UNIT_DEPTH=240``, on the paced
       marker of commit 674d159): 174,925 placed cells with 24,840 hold
       buffers, 21,449 um2 of cells, setup slack +175.2 ps (WC) and
       +510.7 ps (BC), hold slack +55.5 ps and +17.9 ps, every net routed,
       no router DRC violation, and the routed netlist proved equal to its
       RTL in 1.6 minutes. The eight full markers of the large build have
       not been laid out together in the router. Even reduced, the router
       is 70,944 placed cells.
       The peak detector (131,381 placed cells), the pile-up lane
       (92,407), the ghost stage (67,418), the registers, the range
       estimator (58,945), the pile-up lane's live stage (50,415) and the
       formatter (43,063) are laid out whole, above the 40,000-cell unit
       size. Of the peak detector's modules laid out as units of their own,
       the filter and the collector fit that size, and the ambient and
       threshold stage (46,548) and the measurement stage (49,965) do not.
   * - CI time, 30 minutes on 8 cores
     - 45.5 minutes on 8 cores
     - ``.ci/run`` on a clean clone of commit 8862174 with no other long
       job: lint 22 s, elaboration 3 s, test 561 s, coverage 1,071 s,
       formal 340 s, mutants 728 s. The fixes of release 1.3.1 added 50
       test runs, a deeper filtered-row router proof and 7 faults. No run
       held to 2 cores was made for releases 1.2, 1.3 and 1.3.1; the last
       one, before the filter fixes, took 73.0 minutes, so a 2-core run
       now is expected to come close to the 120-minute limit of the CI.
   * - Zoom latency with a coarse dump
     - 20.79 us
     - ``make measure`` (``top_dr10_coarse_dump_r1038``), at the worst end
       of the ranges: 512 coarse bins of 2 ns, 64 fine bins of 125 ps in
       four windows, 16 coarse and 16 fine shots, the retire time of the
       sequencer section's worked example (1,038 cycles) and a memory that
       takes one write beat a cycle. The latency contains the retire time
       of the last coarse shot, so with the testbench's own minimum retire
       time the same row takes 20.58 us (``make test``,
       ``top_dr10_coarse_dump``). 512 bins of 4 ns are longer than the
       window. Missed by design, because a 512-bin dump cannot leave
       through the 128-bit port in 12 us, as the DMA section states.

Unbuilt features and unpredicted fields
=======================================

The parts below are not built, or not predicted by the transaction model.

- Of the later work of the requirements, row interleaving, neighbor-pixel
  coincidence filtering and retroreflector ghost rejection are built. The
  rest is not: ECC on the histogram SRAM and compressed histogram export.
  Without the interleaved mode the laser idles during the zoom decision of
  each row, as in release 1.0.
- Admission at queue thresholds of 1 to 47 is predicted only in the
  ``top_admit_*`` tests, from the decisions that the admission monitor sees
  at the router's admission stages. The other top-level tests have no
  monitor attached, and the model then refuses every pixel-shot at 0 and
  admits every one at other thresholds. The level that each decision is
  checked against is taken at the admission stage's input. It is not
  compared with an independent count of the events in the queue. It is
  checked to be zero exactly when the queue shows no head, to move from one
  cycle to the next by no more than the head taken and one event a port,
  and to add up over a test to the events delivered to the bank.
- Which events a port overrun loses is not predicted, because it depends on
  the bank queue levels. The model takes the lost events from a monitor
  bound into the router (``mlh_tb_overrun_monitor``) and predicts from them
  the histograms, dumps, statistics, flags, error records and interrupt.
- Error events that a source loses before the queues (an invalid shot whose
  tag's previous event still waits, a stray strobe beyond 15 of its parity)
  are not predicted. No test reaches these losses: settings outside the
  commit rules still peaked at three events waiting, so the path is an
  untested, counted safety net.
- The order of zero-denominator records inside a packet, and which of them a
  full queue keeps, are not predicted. Their number and content are compared.
- The top level gives no pipeline offset between a receiver's port-down
  change and the router's marking, nor between ``o_row_start`` and the first
  ``o_fire``. The model uses nominal offsets and prints a note for any
  decision within 4 cycles of such an edge. No test printed one.
- Overruns of filtered rows are taken from the router monitor like other
  overruns. A final event that the coincidence marker loses at the end of
  its hold is not modelled, and no test reaches that loss, which needs a
  port FIFO held full for the whole hold.
- The model assumes that the admission stage of a neighbor port sees a port
  go down in the same cycle as the port's own stage. No pin shows the
  offset.
- The model scores every run since the last reset, and numbers the rows of
  each run from 0. A run starts with the first fire of row 0 after every row
  of the run before has fired, and its settings are those of the first
  ``RUN_START`` written after that run's last trailer. A run in which no row
  fired is not seen, so ``STATUS.RUN_INTERLEAVED`` is predicted from the
  latest run that fired. Runs follow one another in ``top_cover_commit_phases``
  and ``top_commit_*`` (``top_commit_next_run_il_*`` interleaved), and no
  test scores runs of both modes after one reset.

Known weaknesses
================

The weaknesses below were found by tests, probes or reasoning.

- Ghost rejection works only inside the range that section Ghost Rejection
  states. Above 4,095 shots x SPADs every bin above about 0.29 photons a
  SPAD and shot saturates at 4,095, so a saturated source reads 0.29 to
  0.41 photons and a bloom that saturates is at the cap and kept. The
  design review's own example (a 2% bloom of a 100-photon source and a 10%
  target beside a 5-photon source, 16 SPADs) is therefore not met at 1,024
  shots, and at 16 shots the 5-photon source reaches the cap in about one
  row in five, after which no ratio both rejects the bloom and keeps the
  target (``top_ghost_physics_s16`` and ``_s1024`` judge each candidate
  against the range, review row GRI-2).
- A bin just after a saturated retroreflector can have its live count
  clamped, so a weak candidate there is at the cap with the largest
  estimate (11.09 photons) and becomes a source of its pixel. It can reject
  a real target within ``B`` bins of it on a neighbour pixel. No test
  checks such a target (review row GRI-4).
- The ghost stage decides the row's last group 21 cycles after it is
  complete, because the last compares of the group before it come first.
  Every other group leaves within 13 cycles of the next group's completion.
  A row's last result leaves at most 26 cycles after the lanes delivered
  it, against the 32 of the zoom budget, measured by ``gh_period``.
- Each result of a row without ghost rejection that the stage hands on
  while a ghost row's results wait delays them by a cycle. The 26-cycle
  figure assumes that the next row's first result comes at least 67 cycles
  after the last one of a ghost row, which every coarse readout gives; fed
  back to back in the unit testbench the figure reached 34.
- The ghost stage proof (``dv/formal/ghost``) is bounded, at depth 48 for
  order, fields and the leave bound, 40 for the candidates and 36 with a
  free reset, at 16 pixels with reduced candidate data. Induction fails,
  because the checker sees only the stage's ports and no invariant ties its
  group slots and queues to the checker's sets. The proof does not decide
  which candidates are ghosts, and covers the row's last group only up to
  depth 48 (its bound needs 52).
- The accuracy model (``dv/model/accuracy.py``) places fine windows without
  the ghost stage, so an echo in a window that a rejected ghost freed is
  left out of the accuracy share of a ghost point (0 to 4 echoes a row in
  the ghost measurement points).
- The ghost measurement scene adds a retroreflector of 2 photons a SPAD to
  every 16th pixel (every 17th in the ``_spread`` points), so the average
  load is above the 8 events a pixel-shot of the throughput target.
- The Python cross-check of the ghost decision (``lm_ghost_cases``) and the
  transaction model come from one reading of the specification, so they
  are not independent of each other. The RTL is checked against them and
  against the unit testbench's own reference.
- The transaction model predicts the ghost statistic at the end of a run
  only, and does not model a reset during the zoom decision or a
  statistics clear in mid-run for it.
- The formatter sends whatever ghost count its items carry; only an
  assertion flags a count above 8.
- In a pixel with no ambient light the coarse threshold is zero, so an
  empty bin (bin 0 of a flat zero run) can be a valid candidate with a
  probability of 0. Within ``B`` bins of a neighbour's source it is counted
  as a ghost. The ghost tests give every scene some ambient light.
- A saturated source's estimate is only its lower bound (a bin at 4,095 of
  16,384 live SPAD-shots reads 0.29 photons), so at 1,024 shots and 16
  SPADs a 2% bloom of a source of 100 photons a pixel (an estimate of
  about 0.125 photons a SPAD, 32 units) is rejected only at ``q`` of 112
  or more
  (``tg_ghost_cap_s1024_small`` uses 255).
- The detection probability and cap add about 1,140 flops to each lane
  (9,100 in the large build), and the ghost stage holds 15,803, most of
  them in its four group slots.
- The simulator evaluated an unpacked array index with a size cast
  (``counts[2'(row)]++`` over rows 0 to 7) as 2 2 0 0 where Verilator gave
  2 2 2 2. Only a testbench tally was affected, and it was rewritten.

- The coarse record that the fine seeds read holds one copy for each row
  parity, 32 ``fakeram7_2048x39`` in the large build. A store of the seed
  counts of each placed window would take 24 (27,096 um2 less macro area),
  but moves the seed reads into the zoom placement and is not built.
- The fine readout waits six cycles at the first item of each used window
  while the lane reads its coarse record, about 256 cycles a row.
- A row in which many pixels have a zero denominator fills the 16-entry
  error queue with zero-denominator records, and the rest are counted as
  lost in the trailer.
- A DMA error response that returns after its row's trailer is reported in
  the next packet of the same parity. Its information field names the row.
- The range estimator's saturation flag cannot be reached with legal
  settings, so no test sets it.
- The router takes the shot table and the retire two cycles late, as its
  events, but takes a port going down as the receiver signals it. A port
  that goes down in the two cycles after a shot's ``o_retire`` therefore
  marks that shot's pixel-shots on the port as discarded, although no event
  of the shot can be lost then, and their denominators lose the shot. No
  test places a port-down edge there, and the model does not predict it.
- The range estimator takes a lane's item only while the lanes' counts of
  finished pixels stay in step, so it relies on every lane delivering every
  pixel of every row with the same number of windows. A lane that skipped a
  pixel would hold the others for good. The order and the absence of a
  deadlock are checked in simulation (``rg_drift``, ``top_stall_hang_*`` and
  the assertions at the estimator output and the formatter input), not by a
  proof of the estimator and formatter together. The drift test's
  formatter model leaves out header and trailer beats.
- The reciprocal of a live count of more than 16 significant bits (in 1/256
  count) is formed from its top 16 bits, so ``q`` can exceed the exact
  reciprocal by up to 2^-14 of it. It is never below it.
- The pile-up unit testbench's reference follows the same formulas as the
  lane RTL and was written with it. The independent checks of the
  fractional seed and live count are the lane model (``pu_lane_model*``,
  ``lm_*``) and the hand-computed values of ``pu_seed_frac``.
- In the simulator, an assertion started at the clock edge that releases a
  reset of one edge is not disabled, so every next-cycle assertion carries
  ``i_rst_n`` in its antecedent. Verilator does not behave this way.
- The testbench's minimum retire time adds 4 cycles where the sequencer's
  rule adds 2, so the quick and random rows never run at the rule's
  minimum. Only ``top_retire_last_live`` and ``top_retire_last_live_small``
  do.
- The one-SPAD measurement points (``top_meas_sp1_*``) leave out the
  64-event burst, which one SPAD with a dead time of 40 steps cannot
  detect, so the burst part of the throughput target is not run there.
  The retire-edge tests turn the sensor-contract check off without counting
  the late halves they place on purpose.
- The top-level model takes the start cycle of each interleaved pass from
  the router's pass start input, because the pins do not show it. A pass
  start at the wrong cycle between the fires is therefore not caught at the
  top level, only a wrong row, pass or half. The sequencer's own tests
  check the start conditions. The netlist build has no such tap and takes
  the cycle before the first fire.
- The row start of an interleaved row is estimated from the fires and
  trailers (two cycles after the last fire of the pass before it, or after
  the trailer of the row two before it), so a commit that becomes pending
  within a few cycles of a row start is noted by the model and not decided.
  No test in the lists prints such a note.
- The zoom latency of an interleaved run is taken at the shot sequencer's
  zoom-done input, not at the pins, because the next row's coarse pass fires
  during the decision. In release runs that input pulses three cycles before
  the first fine fire.
- The fire monitor checks ``PASS_WAIT`` in the measurement test only, which
  keeps one shot period for every row and reads zero in every point. Other
  tests compare slot 78 with the transaction model alone. The monitor takes
  every ``RUN_START`` write as a run start, although the block ignores one
  while a run is busy, so only the measurement test arms its boundary check.
- The 1,024-shot measurement points, release and interleaved, run one seed
  each, and the two-parity relock bin is reached by one directed test
  (``top_cover_two_parities``) only.
- ``top_il_ir3_large`` and ``top_il_ir3_small`` check every record, the
  pairing of the rows around the coarse-dump row and that row's dump
  against the model. They do not measure the zoom and row latencies of the
  neighbouring rows, which the review row IR-3 also names, so the claim that
  those rows keep the 12 us and 15 us targets rests on the schedule (the
  dump row runs alone) and on the interleaved ``make measure`` points, which
  have no coarse dump.
- In an interleaved run a stray strobe takes the parity of the latest pass
  start, which can come up to one shot period before that pass's first
  fire and is not seen at the pins. Taking the parity of the latest fire
  instead would be visible at the pins, so a model could predict it without
  a tap. The rule was kept as specified.
- The formatter assumes at most two fine pass ends are queued, which the
  sequencer's row-close wait provides. An assertion checks it.
- The random top-level rows draw 16 to 20 shots a pass, to keep ``make
  test`` short. The upper end of the shot-count range is run by
  ``top_dr13_intensity`` and the measurement points of ``make measure``.
- The router proof runs at 2 ports, 16 pixels, 2-entry port FIFOs and
  4-entry bank queues, and its delivery task uses banks 0 and 1 only,
  because with all eight banks the induction ran past 15 minutes. Link
  errors, error events and statistics are outside it.
- Framing and error records are proved at 2 and 4 pixels only, with copied
  payload narrowed to 2 bits a field. Pixel-record contents are bounded to
  depth 8 at 8 pixels, which reaches the first pixels of a row only.
  Progress is bounded to depth 13 at 2 pixels, so of the progress group only
  ``p_gap`` is checked.
- The accumulator proofs run on one bank of 4 sub-banks of 2 rows with 2-bit
  counts. The read-back property is bounded to 12 cycles.
- Mutants M01 and M12 are not caught by ``top_row_small`` or
  ``top_rand_small_11`` in a probe on copies. They are killed by their unit
  tests in ``make mutants``.
- Verilator 5.052 gives every iteration of a ``for (genvar)`` block one
  shared sampled value of ``$past`` and ``$stable``, so assertions inside
  generate loops compare registered copies instead. This was the cause of
  the stop of ``top_row_small`` on ``a_active_only_at_row_start`` in
  Verilator, and no RTL hazard.
- Verilator leaves stale counts in a covergroup that was never sampled, so
  the coverage report counts a group only when its started bin reads one.
  Every group of the test plan has a started bin.
- The minimum input delays of a unit layout count from a launching clock
  whose latency is the earliest register clock arrival of the unit's own
  tree at the fast corner. One latency serves both corners, because the
  SDC has no latency by corner, so at the slow corner, where the tree is
  later, the inputs are still padded for the difference. In the routed
  range estimator a timing probe found the earliest register clock arrival
  at 86 ps at the fast corner and at 142 ps at the slow one. The latency is
  taken from the placement estimate of the tree, which routing lowered by
  1 to 26 ps in the units of ``make pnr``, so sign-off counts the inputs
  from the routed tree's earliest arrival and their hold slack there can
  be that much under the repair margin.
- Most hold buffers of a unit lie on short register-to-register paths, such
  as a storage register that holds its value through a mux, or a stage of
  one gate. Hold repair lengthens each of them to the 50 ps clock
  uncertainty, the register's hold time and the 20 ps repair margin, as it
  would in the integrated block. By ``make pnr`` the range estimator had
  14,853 hold buffers before the filter (18,987 with its totals), where it had 17,017 with the minimum delays counted
  from the ideal clock, and the crossbar 11,095, where it had 12,035. The
  crossbar has 78 input bits, so nearly all of its buffers are internal. A
  probe layout of the range estimator with its minimum input delays raised
  to 1,000 ps, which leaves no input to pad, kept 13,535. The flow's own
  hold repair after the clock tree stops at its buffer limit in most units,
  and the second repair of ``syn/cts_repair.tcl``, with a higher limit,
  clears the rest.
- The ambient field of the pixel record saturates at 4,095.94 counts a
  coarse bin, as the record format sets. A pixel whose coarse bins saturate
  and whose live counts clamp reports that maximum, marked only by its
  saturated and live-clamp flags (``top_meas_b128_w0_p450_s1024``, pixel
  17).
- The bank queues of the small build rarely hold more than two or three
  events, because two ports bring at most one event a cycle to a bank,
  which takes about one a cycle. Its admission tests refuse pixel-shots only
  at thresholds of 1 to 4, so the small build's decisions at higher
  thresholds are all admissions.
- The port FIFOs are protected from overrun only inside the load that the
  router section states. ``top_port_overrun`` sends about 51 events a shot
  at one return time on eight pixels of bank 0, one on each port, all within
  the pin rules, and 5,675 events were lost to overrun over 64 shots (about
  11 a port and shot). An overrun loses part of a pixel-shot while its
  denominator is kept, so that pixel's histogram lacks the lost events and
  only its overrun flag and error record show it. The whole pixel-shot rule
  of the router does not cover this loss. No test overruns the small build.
  Its two ports send at most one event a cycle into one bank, and two probes
  outside the test lists lost no event: the load above on pixels 0 and 16,
  and about 120 events a pixel-shot on the same two pixels placed in one
  sub-bank with 8 ns coarse bins.
- A 1,024-shot measurement point holds about 3 GB in the simulator, and 4
  to 5 GB with filtered rows, so ``make measure`` with five points side by
  side beside other jobs ran out of the machine's 23 GB once (the process
  was stopped by the system, the point passed when run alone). Three
  filtered 1,024-shot points side by side peaked at about 15 GB.
- Rows of the fault table whose old text occurs more than once within 100
  lines of their line (M01, M05, M14, M15, M21, M25, M26, M29, M33, M43,
  M44, M46, M53, M54) stop the mutant run as ambiguous when their line moves, and
  their line number must then be set again. A row whose line is rewritten
  while the old text stands once on another line within 100 lines is
  applied to that other line without warning, as M36 was before it left
  the table. A row whose number comes to hold the same text on another line
  is also applied there without warning, which happened to M01 and M05 when
  row interleaving moved their lines. The mutant run does not detect either
  case, so after an RTL change the numbers are traced with
  ``dv/mutants/follow.py`` from the last checked commit. That script traces
  a line within its own file only, so a line moved unchanged into another
  file is reported as rewritten, and its row is set by hand, as M05 and M08
  were when the shot sequencer was split.
- One Verilator build holds every top-level test, and Verilator inlines its
  tests into one coroutine of about 26 MB of C++, which is compiled at
  ``-O0`` without exception handling (``dv/cxx_large.sh``) because ``-O1``
  had not finished after 13 minutes. That compile took about 157 s of CPU
  time and 4.7 GB, against 232 s and 6.1 GB with exception handling. The
  rest of a top-level model is built at ``-O1`` in eight compile groups.
  Keeping the tasks apart (``-fno-inline-funcs`` or the
  ``no_inline_task`` metacomment) builds only with ``IMPURE`` waived, which
  Verilator warns may schedule a task's reads of module variables wrongly,
  and ``--output-split-cfuncs`` does not split a coroutine, so neither is
  used. The accumulator testbench's coroutine is about 112 MB, the largest
  compile of ``make coverage`` (about 7.2 GB and 6 minutes of one core
  when it was last timed alone, with exception handling).
- Coverage runs the top-level tests about 1.5 times slower than the same
  model without coverage, because every line, branch and cover bin is
  counted. Both kinds are needed by the coverage goal.
- The test runners start the runs of a fresh build folder in a fixed order
  (measurement and long tests first, then top-level tests, then unit tests),
  because no run has a time yet. A clean clone, as CI uses, therefore starts
  some long top-level tests (``top_il_stop_small``, ``top_il_stall_small``,
  ``top_rows_overlap``) among the others rather than first. Later runs in the
  same folder, ``make coverage`` after ``make test`` and ``make mutants``
  after ``make test`` go by the times kept in ``durations.tsv``.
- The simulator compiles the design anew for every test and seed, because
  its batch mode either compiles every row again or takes one random start
  state for all its rows. A top-level compile takes about 1.7 s of CPU
  against 4 to 70 s of a run.
- The peak detector's unit testbench keeps the row settings fixed, so a
  settings change just before the first item of a row is exercised only by
  the top-level tests (``top_shadow``, ``top_dr06_shadow``). The pile-up
  lane and the peak detector take the row settings one to three cycles late
  and rely on the row-set rule that a set never changes inside a pixel
  (assertion ``a_block_span``).
- The bank queue head is read through a compare of its row with each of the
  12 rows, a column select and the write stage bypass, the router's latest
  path (``make synth UNIT=mlh_router``, +448 ps). A registered head is not
  built.
- In the dead-span sums of the pile-up lane (``mlh_pileup_dead``), the
  entries of the ``reach`` vector above ``DEAD_MAX - 2`` are assigned and
  never read. Synthesis removes them.
- The split of the peak detector into its collector, ambient and
  measurement modules was proved equal to the detector before the split by
  Yosys's equivalence induction (every register and output, 29,962 bits).
  The equivalence checker gave no answer within its 25-minute budget, and
  eqy left 41 of 613 partitions unproved, all in registers with a
  synchronous reset or a stall enable, where its cut showed the reset and
  the enable as free inputs. The cause was not settled. The routed netlist
  of every peak module is proved equal to its RTL by ``make pnr``.
- The whole-block estimate of ``make synth`` reports the latest paths of the
  worst modules only, so chains that cross several units (time correction to
  the shot table, admission to the crossbar, bank queue read into the bin
  mapping) are timed in the whole but not listed by name.
- The whole-block synthesis of ``make synth`` is not repeatable to the cell
  when one unit changes. After the split of the shot sequencer, units whose
  RTL did not change moved by up to 4.3% in cells, and the large build's
  estimate went from +285 ps to +225 ps on a path from an event receiver
  into the formatter's error queues, which the split did not touch.
- A write of ``GLB_COINC`` is refused only outside 464 to
  ``COINC_HOLD_MAX``. The ``W`` term and the calibration term of the
  minimum hold depend on the clock and on the calibration table and are not
  checked, so software must program the hold for both (section Coincidence
  Filter, Minimum hold). With calibration offsets of adjacent pixels far
  apart the minimum exceeds ``COINC_HOLD_MAX``: offsets 2,047 steps apart
  with ``W`` of 255 need about 530 cycles at 450 MHz, and such a row loses
  partners that a port backlog puts more than 480 cycles apart.
- The eight coincidence markers of the large build come to about 1.06
  million cells and 145,000 um2 (eight times ``make synth UNIT=mlh_coinc
  COINC_UNIT_DEPTH=240``),
  over four times the rest of the router, because every held copy is
  compared in every cycle, as the architecture chose.
- The markers still slow an unfiltered large-build top-level test, in the
  simulator's two-state mode that the test runner uses. Runs of
  ``top_row_large`` on one core each, two to four side by side with the
  simulator's repeatable path on a machine with no other job, outside
  ``make``, took in CPU time:

  - 6.8 to 7.7 s before the filter (commit 63099b4), and 7.6 to 8.9 s with
    each marker cut to its unfiltered pass-through;
  - 28.4 s on commit 11cd7ec, 17.8 to 18.0 s on commit 3595429 and 19.7 to
    23.3 s on commit 18af3bc (compare gated on live copies only, reject
    totals ungated);
  - 8.0 to 8.5 s on commit 18af3bc with a 4-copy line, 14.5 to 15.5 s
    without the marker's assertions, 13.2 s in four states and 11.6 to
    11.9 s with every assertion of the block dropped by a simulator option;
  - 15.0 to 16.7 s once the line-wide terms of the marker's assertions were
    reduced to one bit or a count outside the properties (the present RTL).

  So the 240-copy line costs about 6 s in two-state mode beside its
  assertions, and no one block was found to hold it: a copy that gated the
  head copy's read, the reject totals or the line update each ran within
  the spread of the unchanged RTL. This list said before that the head
  copy's read held most of it, which these runs do not bear out. Most of
  the CI time added by the filter comes from this and from the new
  filtered tests.
- The router proof covers filtered rows only by a bounded check of depth
  17 (task ``coinc`` of ``dv/formal/router``), with events in the first
  seven cycles on four pixels and two tags, calibration 0, windows of 0 to
  3 steps, corrected times of -2 to 7, a hold of 4 and every bank ready.
  The tasks ``deliver`` and ``whole`` prove unfiltered rows by induction,
  with invariants of the marker and admission that show the markers owe
  nothing there. The marker alone (``dv/formal/coinc``) is proved by
  induction at depth 4 with lines of 4 and 8 copies and 4 pixels a port:
  an owed event leaves exactly once, as a push of its own fields, a reject
  counted in its pixel's total of its half or a reported loss behind a full
  output stage, never as a reject when it lies outside the coarse range,
  and within its hold when the hold is kept from reset, and the totals and
  the push credit follow the specification. Marks and matches have no
  unbounded proof, so which way an event leaves is checked only by the
  bounded task and the simulation tests, and neither the oldest-first
  order of filtered pushes nor the latency of a filtered event is proved.
- Yosys's SystemVerilog reader takes an index of the form
  ``bits[W'(int'(x) + k)]`` as another entry than the simulator does (a
  two-line module shows it), which made the marker's owed invariant fail in
  the proof with no fault of the design behind it. The invariant indexes
  the output stage as ``stage_rd_r + STAGE_PTR_W'(entry)`` instead. Other
  proof code of that form would meet the same misread.
- Three of those invariants (``inv_owed``, ``inv_rejects``, ``inv_held``)
  hold only while a parity's filter enable never falls under an owed
  marker event, which the active-set and pass-end rules give at the top
  level and the specification states. Only the filtered top-level tests
  check it there.
- A filtered event reaches its bank queue seven cycles after it reached the
  router, against two for an unfiltered one, and the rejects of a retire
  reach the in-flight count nine cycles after the sequencer's retire pulse.
- The margin of a bank queue at the largest queue threshold (63), while a
  marker releases a filtered burst beside an unfiltered row, rests on
  ``tc_coinc_pace_il`` and ``tc_coinc_pace_burst_il``, as the router section
  says. Both lose no event, but their bank queues peaked at 49 entries
  (large build, flat return of the unfiltered row) and at 3 (unfiltered
  burst on the same bank), so no test brings a bank queue near 96 during a
  release. Both also passed on the marker before its push credit, so they
  do not show the credit itself. The marker's unit tests
  (``cm_late_burst``, ``cm_paced_mixed``) show the paced rate and the
  four-entry stage, and fail with the two-entry stage.
- The hold limit ``COINC_HOLD_MAX`` (480) is a build parameter of the top
  with its default in the marker package. It must stay from 472 to 511.
  The register block refuses a limit below the reset hold of 472 at
  elaboration, because ``GLB_COINC`` would leave reset outside the range
  that its writes keep, and the top refuses a limit above 511, because the
  marker counts one cycle's rejects in 8 bits. The transaction model and
  the register unit test take 480 as a constant, so a build with another
  limit is checked only at the top level.
- The hazard of a reused tag finding the old shot's copies cannot arise at
  legal settings, because a copy has expired or closed before a tag with a
  retire time at its minimum is reused. ``tc_coinc_tag_reuse`` therefore
  runs a retire time of 160 cycles, below the shot sequencer's minimum,
  which a commit does not check. The marker's unit tests use retire times
  of 300 to 700 cycles, so some seeds never reach the expiry path.
- The range of a flat corrected ambient in the coincidence section was
  computed at 512 coarse bins of 1 ns with the photon-physics model before
  rejects outside the coarse range left the reject total, and was not
  computed again. A probe of the present model (8 pixels, 32,768 shots,
  outside the repository) at 128 bins of 1 ns and a 40 ns dead time put
  the first quarter of the range 13.8% low at 4 photons with
  ``coinc_min`` 1 and 10.3% low at 2 photons with ``coinc_min`` 2, beyond
  the 10% of the table, while the table's rows at 512 bins may now
  understate the range (4 photons at 40 ns with ``coinc_min`` 2 came to
  0.985 to 1.078). The top-level checks at 128 bins
  (``top_coinc_physics_b128*``, 2 photons) are flat within 10%.
- The photon-physics check of the filter (``top_coinc_physics_*``) measures
  the flatness of the corrected ambient by applying the integer lane model
  to the dumped coarse histograms, because the block's corrected bins are
  not visible at the pins. The record's ambient field is compared with the
  transaction model only. The physics model uses the testbench's sensor
  physics (no afterpulsing or crosstalk) and assumes every partner pair
  lies within the hold. The top-level check runs at 1 photon a SPAD per
  512 ns with 512 coarse bins, because the port backlog of the sensor
  contract allows about 1.3 there, and at 2 photons with 128 bins of 1 ns
  (``top_coinc_physics_b128``), where the shorter arrival span allows about
  3.5. The 4-photon edge of the flat range and dead times above 4 ns are
  checked in the standalone model only.
- In a fine pass the lane takes the rejects from the coarse reject density
  scaled to the fine denominator, not from the fine pass's own reject
  total. The reject term is rounded to 1/256 coarse count before the
  scaling (up to 1/512 count a bin), and the ratio ``S / live`` saturates
  at 256, where the live count is near its clamp.
- The lane's reciprocal of ``coarse_bins`` needs 14 cycles after a change
  of the row set. A simulation assertion checks it, not the hardware.
- A filtered item takes four cycles more through the pile-up lane, and the
  first unfiltered item after a filtered readout can wait up to four cycles
  to keep the order. Runs with no filtered row keep the release latency.
- With a sensor pixel order set, the testbench's sensor holds a shot's
  events behind earlier-ranked pixels, so a scene with ambient light across
  the gate could push events late. The tests that set an order stay inside
  the contract.
- The cover module tells trailer and error-record beats by their top four
  bits, so record beats of pixels 112 to 127, and totals beats, can be
  sampled as trailers or error records. This touches cover sampling only.
  Its coincidence pairs are counted from the pins and differ a little from
  the model's (1,425 against 1,398 in ``tc_coinc_pairs``).
- Fault M55 (a loop bound of the marker's oldest-first pick) is waived: at
  a line depth of 240 the loop stops at the same shift under both bounds,
  and the equivalence script cannot read the marker (the unroll limit, and
  memory when it is raised). Any later fault of the marker can only be
  killed or waived.
- The router's unit testbench leaves the filter inputs ``i_cal`` and
  ``i_coinc_hold`` unconnected and does not check the reject outputs. The
  marker's unit tests and the top-level tests do.
- The readout sequencer doubled in placed cells (9,818 to 20,828, with
  5,449 hold buffers), because it selects the reject and out-of-window
  totals of every pixel at readout. The bin mapping's hold slack at the
  fast corner is down to 5.3 ps (``make pnr``), still positive.
- The large build's estimated slack of ``make synth`` fell from +218 ps
  (commit 779c34b) to +70 ps (commit 674d159), on a path inside the
  pile-up lane's live-count stage, whose RTL the filter fixes did not
  change. The lane's own layout unit met setup with +128.4 ps at the slow
  corner on commit 779c34b and was not laid out again.
- The large build's cell area without macros grew from 215,667 um2 to
  387,327 um2 (``make synth``, commit 674d159), mostly the eight markers
  and 144,115 cells
  of the pile-up lanes' filtered-row rule, which every lane carries whether
  a row is filtered or not.

