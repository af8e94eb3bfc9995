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

The tests below fail and stay in their lists.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``acc_saturate`` in Verilator
     - Marked ``known-verilator``, so it is a known issue in Verilator runs
       only and is left out of the coverage merge. Its saturation timing
       check stops with four updates accepted and four losses reported,
       while the test passes in the simulator. Not traced. Other unit
       benches that failed only in Verilator did so on two writes of one
       signal at one clock edge, which Verilator 5.052 can resolve to the
       first.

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
   * - ``make ci`` within 30 minutes
     - about 45 minutes
     - ``.ci/run`` on 8 cores: lint, elaboration and tests about 7 minutes,
       coverage about 32, formal and mutants about 6. Every top-level test is
       a separate Verilator build of the whole design in the coverage step.
       Selecting the test at run time with a plusarg would leave one build a
       size.
   * - Test plan cover points
     - 51 of 56 counted bins hit
     - ``make coverage``. Not hit: a commit during the row wait, the zoom
       decision and the run end, the link overrun class and a segment slip
       on the upper half. The 21 bins of ``row_cg`` (row settings and
       injected conditions of every scored row) are not counted at all,
       because the group has no started bin (see the weaknesses). Lines
       (99.2%) and branches (98.6%) meet 90%.
   * - Whole-block synthesis slack
     - -191 ps (large), -97 ps (small)
     - ``make synth``, the synthesis tool's estimate of the repaired layout
       with each unit kept as its own module. The worst estimated paths run
       through the reciprocal's Newton-Raphson step and its multiply-back in
       the pile-up lanes, whose unit layout meets 2,222 ps with 127 ps at the
       slow corner. The estimate moved between +37 ps and -191 ps across
       runs of nearly the same RTL, flat and with units kept, which is
       larger than the tool's stated spread of 3% of the clock. The path
       report before repair shows failing paths in both builds (worst -346
       ps in a flat run), in the reciprocal's second partial product, the
       pile-up seed product, the peak detector's candidate insert (fan-out
       of 85) and its 40-bit response subtract, the filter's adder chain and
       the router's port FIFO to bank queue write.
   * - Layout of the whole block
     - by unit only
     - ``make pnr``. Every layout unit meets setup and hold at both corners
       with every net routed and no router DRC violation, but the router's
       own logic outside its admission stages, crossbar and bank queues, and
       the top-level glue, are in no unit. The zoom controller, the crossbar
       and the readout sequencer are laid out at reduced sizes. The peak
       detector (78,000 cells) and the pile-up lane (42,000) are laid out
       whole, above the 40,000-cell unit size. The peak, pile-up, register,
       zoom and bank queue units were laid out before the second hold repair
       step was added to the layout settings, and were not rerun.
   * - Equivalence of the bank queue layout
     - proved from reset only
     - ``make pnr UNIT=mlh_bank_queue``. The proof from any start state gave
       no answer within its limit. Its 96-entry array is read at a pointer
       that passes 95 only in states that no reset reaches. A proof from two
       reset cycles passed in a run outside the make target.
   * - Gate-level ``top_row_small``
     - not finished
     - ``make gls``. On the small netlist of this landing's RTL the test
       gave no result in two runs, one stopped after 42 minutes and one still
       running after 26, where it passed on the netlist of the previous
       landing's RTL in under 7 minutes. The cause (a slow run,
       an unknown value that locks a loop, or a hang) is not traced. The
       check from unknown state passes: every control output is known during
       and after reset.
   * - Zoom latency with a coarse dump
     - 20.6 us
     - ``make test`` (``top_dr10_coarse_dump``). Missed by design, because a
       512-bin dump cannot leave through the 128-bit port in 12 us, as the
       DMA section states.
   * - Mutant waivers, at most two
     - three waived
     - ``make mutants``. M36 (RAM wrapper reloads its read register on idle
       and write cycles) changes read data only in cycles where the
       wrapper's read data are undefined, as the macros' are. It is shown
       unobservable under that rule by induction (``dv/mutants/equiv.py
       M36``) and waived, beside the equivalent faults M17 and M29.

Unbuilt features and unpredicted fields
=======================================

The parts below are not built, or not predicted by the transaction model.

- The model predicts admission only at queue thresholds of 0 (refuse every
  pixel-shot) and 48 or more (admit every one). Thresholds between depend on
  bank queue levels, and no top-level test uses them.
- Port FIFO overrun is predicted as none and compared against zero, since
  the router section states that it cannot happen inside the sensor
  contract.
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
- The same-ID wait of the DMA, which holds a burst while bursts of another
  row with the same ID are outstanding, is not reached by any test (it needs
  a response four rows late).

Known weaknesses
================

The weaknesses below were found by tests, probes or reasoning.

- Each lane keeps the coarse record of its last coarse readout only, which
  the fine seeds read. Row interleaving, which is later work, would need a
  second record.
- The fine readout waits six cycles at the first item of each used window
  while the lane reads its coarse record, about 256 cycles a row.
- A row in which many pixels have a zero denominator fills the 16-entry
  error queue with zero-denominator records, and the rest are counted as
  lost in the trailer.
- A DMA error response that returns after its row's trailer is reported in
  the next packet of the same parity. Its information field names the row.
- An event checked by the sequencer in the last live cycle of its tag reaches
  the router after the retire and becomes an orphan with no discard counted,
  so the histogram loses it while the denominator keeps the shot. This needs
  a retire time below the sequencer's minimum, which a commit refuses.
- The range estimator's saturation flag cannot be reached with legal
  settings, so no test sets it.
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
  ``row_cg`` has no started bin and is reported as not counted.
- The port minimum delays count from the clock source, so every input is
  padded for the clock-tree latency plus the hold uncertainty in layout.
  The range estimator gets about 20,000 hold buffers, and the crossbar
  reached the flow's hold-buffer limit.
- ``accuracy.py``'s integer side-by-side check reports one ambient mismatch
  of 128 pixels in 6 of the 30 row checks of ``make measure``, while the
  scoreboard, which compares the same field bit for bit, passes. The
  histogram files carry no walk table or ToT sums, so that side-by-side
  check assumes a zero walk table. Not traced further.
