.. =============================================================================
.. known_issues.rst : failing tests, missed targets and open work
.. =============================================================================

============
Known Issues
============

.. sectnum::

This is the one list of the block's failing tests, missed targets, unbuilt
features and known weaknesses. A test named here runs in ``make test`` and is
marked ``known`` in its list, so its failure is reported but does not fail the
run.

Failing tests
=============

The tests below fail and stay in the suite.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``pu_seed_leave``
     - The fine pass subtracts one coarse seed per window for the whole
       window, so coarse events before the window keep counting after they
       leave the dead span (second reading, SR-4). A seed per coarse bin of
       the dead span is not built.
   * - ``top_meas_b512_w1_s1024``
     - At 1,024 shots a pass at 400 kHz needs millions of cycles, and the
       test ends on its cycle watchdog, so the targets are not measured at the
       upper end of the shot-count range.
   * - ``top_meas_b246_w3_s1024``
     - As above, for 246 coarse bins of 8 ns.

Missed targets
==============

The targets below are missed or not yet measured. Each figure names the test
that measured it, run by ``make test``.

.. list-table:: Missed targets
   :header-rows: 1
   :widths: 28 18 54

   * - Target
     - Best figure
     - Measured by, and reason
   * - Accuracy, 99% of echoes within a quarter fine bin
     - 97.73%
     - ``top_meas_b512_w1_s16`` (512 bins of 2 ns). The floating-point model
       approximates the fine dead-span seed and the ambient candidate set, so
       part of the gap may be in the model. Not analysed further.
   * - Accuracy, as above
     - 98.25%
     - ``top_meas_b246_w3_s16`` (246 bins of 8 ns).
   * - All four targets at 1,024 shots
     - not measured
     - See the failing tests above.
   * - Accumulator, one update a cycle on mixed traffic
     - 0.824 a cycle
     - ``acc_rate``, on uniform random words of one bank. Every update reads
       and writes its sub-bank, and the six-word write buffer does not hide
       the runs of one sub-bank in random traffic. Alternating sub-banks
       give 1.000, one word 1.000 and one sub-bank 0.505. The largest load
       of the requirements is 0.29 a bank.
   * - Zoom latency with a coarse dump
     - 20.6 us
     - ``top_dr10_coarse_dump``. Missed by design, as the DMA section states.
   * - Coverage, 90% of lines and branches
     - not in CI
     - The coverage flow with Verilator is not part of ``make ci``, and the
       top-level testbench does not yet run in Verilator (see below).
   * - Layout, equivalence and gate-level checks
     - not run
     - ``make pnr`` does not exist yet. The full-size design synthesizes
       (``make synth``) but has not been placed and routed.

Unbuilt features
================

The parts below are not built yet.

- The lanes raise no error event for a pixel with a zero denominator. The
  pixel record carries the ``no_denom`` flag.
- The transaction model does not predict pile-up correction, filter,
  candidates, zoom placement or echo fields bit for bit. Echo fields are
  checked for format only, and fine windows are found from the DMA dump.
- There is no top-level test of DR-4, of threshold discards in DR-2, or of
  the plateau case of DR-14. Each is covered by a unit test only.
- Cover points of the test plan other than the pixel record fields are not
  written.

Known weaknesses
================

The weaknesses below were found by tests, probes or reasoning.

- The top-level testbench builds in Verilator, but ``top_row_small`` stops
  there on the register block assertion ``a_active_only_at_row_start``, while
  it passes in the simulator. The cause has not been traced.
- The lanes and the range estimator each have their own pipelined integer
  square root (``mlh_isqrt`` and ``mlh_range_sqrt``), with different
  handshakes. One module should serve both.
- No test measures the update rate of a flat return at one bank after the
  word-pair swap (integration finding IN-2).
- A fine window whose pixel has an ambient of zero has a threshold of zero, so
  a placed window with no counts still reports an echo of zero signal. The
  accuracy check leaves such echoes out.
- The range estimator's saturation flag cannot be reached with legal
  settings, so no test sets it.
- The sequencer keeps stray-strobe error events in a 3-bit pending count, so
  more than seven waiting at once lose events. The statistics stay exact.
- A DMA error response that returns after the next row of the same parity
  has started its dump stops that row's dump instead.
- The formatter assumes at most two fine pass ends are queued, which the
  sequencer's row-close wait provides. An assertion checks it.
- Formal proofs are bounded except the accumulator's count property, which
  closes by induction with 2-bit bins only. The router proof covers the
  crossbar with 2 ports and 2-entry queues to depth 12. The framing proofs
  reach depths of 8 to 21 cycles, and no 8-pixel proof reaches a trailer.
- The synthesized block has about 1.4 million cells, 319,000 of them
  registers, mostly in lane pipelines, the zoom table (51,000 flops) and the
  bank queues. Area has not been reduced.
