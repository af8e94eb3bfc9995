.. =============================================================================
.. design_review.rst : faults found in the architecture and their cover
.. =============================================================================

=============
Design Review
=============

.. sectnum::

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan against the
requirements gave six more cases, and integration of the units found two
more. Each fault is listed below with its fix and the tests or runs that cover
it. Test names are those of the lists in ``dv/tests/``, and every listed test
passes unless the row says otherwise.

Architecture review
===================

The faults of the first review are given in the table below.

.. list-table:: Architecture review
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - Late photons of a shot near the window end arrive after a retire time
       of window plus link latency, so they are dropped as late after earlier
       events of their pixel-shot were binned.
     - The retire-time minimum counts the coarse range, dither, reference
       limit, calibration, link latency and the port backlog. In-flight
       counting starts at the receiver. A coarse range that does not fit
       32,768 steps with the margins is refused at commit.
     - ``seq_edge``, ``bm_edges``, ``acc_hits``, ``ro_order``,
       ``rg_regs_rules``, ``top_dr01_retire``
   * - DR-2
     - high
     - Discard counts, out-of-window totals and flags had one copy per pixel,
       so the next coarse pass changed the row being read out.
     - All per-pixel pass state is kept per half.
     - ``rt_two_pass``, ``bm_edges``, ``acc_saturate``, ``acc_random``,
       ``top_dr02_halves``. The top-level test has out-of-window traffic in
       both rows but no threshold discards, because the reference model does
       not predict them.
   * - DR-3
     - high
     - Two maxima of one broad return were both kept, so the ambient went
       negative. Eight candidates could leave no bin outside the spans.
     - Non-maximum suppression on insertion, union count of the excluded
       bins, clamp at zero, and a flagged whole-range fallback.
     - ``pk_flat``, ``pk_dr3``, ``top_dr03_suppression``
   * - DR-4
     - medium
     - A seed scaled by the fine denominator was written before that
       denominator was known.
     - The zoom table holds the unscaled coarse sum and coarse denominator,
       and the lane scales them at readout.
     - ``pu_dr4``. No top-level test exists, because the reference model does
       not predict fine live counts.
   * - DR-5
     - medium
     - One error queue served two rows in flight.
     - Two queues by row parity, and the formatter drains only its row's.
     - ``of_next_row_err``, ``top_dr05_error_rows``, formal job
       ``framing`` (property ``p_err_watch``, bounded)
   * - DR-6
     - high
     - A commit during the fine pass changed the settings of the row in
       flight.
     - Two active sets selected by row parity, loaded at the row start.
     - ``rg_regs_midrow``, ``top_dr06_shadow``, ``top_shadow``
   * - DR-7
     - high
     - A port down for part of a pass left the denominators at the full shot
       count.
     - A down port closes its open pixel-shots, and every valid shot that
       overlaps a down interval is subtracted once for each of its pixels.
     - ``rx_down``, ``rt_port_down``, ``rt_once``, ``top_dr07_port_down``
   * - DR-8
     - high
     - Stopping a dump after an error response left issued bursts without
       their data, so the row never ended.
     - After an error the DMA issues no address, completes every issued burst
       with strobes low, collects every response, then releases readout.
     - ``dma_slverr_first``, ``dma_decerr_first``, ``dma_slverr_mid``,
       ``dma_decerr_mid``, ``dma_err_late``, ``top_dr08_dma_error``
   * - DR-9
     - medium
     - One parity fault was counted both as a parity error and as a segment
       slip.
     - The partner half of a parity-dropped event is dropped silently, and a
       slip counts only with good parity on both halves.
     - ``rx_segment``, ``top_dr09_link_classes``
   * - DR-10
     - high
     - A coarse dump of 512 bins cannot leave through the 128-bit port within
       the zoom budget.
     - None is possible at this port width. The specification states that a
       row with a coarse dump misses the zoom target.
     - ``dma_rate``, ``top_dr10_coarse_dump`` (20.6 us measured)
   * - DR-11
     - medium
     - The zoom budget left out the port backlog.
     - The budget was recomputed with the backlog term.
     - ``top_meas_b512_w0_s16``, ``top_meas_b512_w1_s16``,
       ``top_meas_b246_w3_s16``. The 1,024-shot cases do not finish within
       the watchdog and are listed as known issues.
   * - DR-12
     - high
     - With SPADS of 16 the corrected bin was scaled down by SPADS, so the
       square-root threshold missed weak echoes.
     - The corrected bin is ``h x D x SPADS / live``.
     - ``pu_dr12``, ``top_dr12_spads16``
   * - DR-13
     - medium
     - A 64-event burst every shot for 1,024 shots overflowed a 16-bit
       intensity.
     - Intensity is signal per shot in UQ10.6 and saturates with a flag.
     - ``rg_directed``, ``top_dr13_intensity``
   * - DR-14
     - medium
     - A plateau gave a zero parabola denominator, and a large walk entry on a
       first-bin echo wrapped the range.
     - The parabola falls back to the centroid, and a negative time is
       clamped to zero with a flag.
     - ``rg_directed``, ``rg_random``, ``top_dr14_clamp``. The top-level test
       covers the clamp only.

Second reading of the plan
==========================

The six cases of the second reading are given in the table below.

.. list-table:: Second reading
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-1
     - high
     - A row start copied the shadow set only when a commit was pending, so a
       single commit applied to every other row.
     - Without a pending commit, a row start copies the other parity's set.
     - ``rg_regs_rows``
   * - SR-2
     - high
     - An admission discard followed by an orphan, or a port-down shot
       followed by an orphan, subtracted one lost pixel-shot twice, and the
       denominator could go negative.
     - One discarded bit per pixel and tag, counted once when a valid shot
       retires.
     - ``rt_once``
   * - SR-3
     - high
     - The retire-time minimum allowed a backlog of 64 events, while a flat
       return at the full load with a burst queues 184 events on one port.
     - The backlog term is 184 events plus a margin of 48, 464 cycles. The
       budgets were recomputed.
     - ``top_dr01_retire``, ``top_meas_b512_w0_s16``
   * - SR-4
     - medium
     - One seed per fine window keeps subtracting earlier coarse events after
       they have left the dead span inside the window.
     - Not fixed. The lane subtracts one seed per window, and the
       specification states the limit.
     - ``pu_seed_leave`` fails and is a known issue.
   * - SR-5
     - medium
     - Legal settings gave fine windows narrower than a coarse bin, so a
       short pulse fell outside its window.
     - A commit is refused when the fine window span is shorter than one
       coarse bin.
     - ``rg_regs_rules``
   * - SR-6
     - high
     - A long output stall let the coarse pass of row r+2 start while row r
       still used its active set and error queue.
     - The coarse pass of row r+2 waits until row r's trailer is accepted.
     - ``seq_schedule``

Integration
===========

The two faults found when the units first ran together are given in the
table below.

.. list-table:: Integration
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - IN-1
     - high
     - A flat return on every pixel, with each port sending its pixels in the
       same order, sent most port heads to one bank at once. A bank queue
       took one head a cycle, so the port FIFOs overran on clean traffic
       (855 events in one test).
     - A bank queue takes every head that targets it in the same cycle while
       it has room for all ports.
     - ``top_dither_edges``, ``top_edge_bins``, ``top_meas_b512_w0_s16``
   * - IN-2
     - medium
     - Events of every pixel of a bank at the same bin fell in one sub-bank,
       which serves one update per two cycles.
     - Word pairs are swapped by bit 1 of the local pixel, so pixels from
       neighbouring ports use alternating sub-banks.
     - ``acc_random``, ``bm_random``, ``ro_order``. No test measures the
       rate of a flat return at one bank, which is a known issue.
